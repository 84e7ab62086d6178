// Delay bank of the codeless monitor: 21 delays in three lanes, and the dump
// buffer that holds the sums of the last finished integration for the loop
// update and the record. The buffer is written while the lanes visit the
// integration end sample and stays until the next end.
module jnd_codeless_bank (
    input wire clk,
    input wire rst_n,

    input wire        bank_load,
    input wire        bank_valid,
    input wire        bank_start,
    input wire        bank_dump,
    input wire [31:0] bank_pp,
    input wire [10:0] bank_wi,
    input wire [10:0] bank_wq,
    input wire [ 5:0] bank_sc_half,
    input wire        bank_cos,
    input wire [ 3:0] bank_chip_shift,
    input wire [31:0] bank_spacing,

    output reg         bank_dump_done,
    output reg  [47:0] bank_dump_or,
    output reg  [23:0] bank_dump_chips,
    input  wire [ 4:0] bank_rd_delay,
    output wire [47:0] bank_rd_sr,
    output wire [47:0] bank_rd_si,
    output wire        bank_rd_sat
);

  `include "jnd_defs.vh"

  localparam integer LANES = 3;
  localparam integer SUM_W = MON_SUM_W;
  localparam [4:0] PROMPT_DELAY = MON_PROMPT[4:0];
  localparam integer LAST_DELAY_INT = MON_DELAYS - 1;
  localparam [4:0] LAST_DELAY = LAST_DELAY_INT[4:0];

  // Sample window step, 0 in the load cycle
  reg [2:0] bank_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_count <= 3'd7;
    end else begin
      bank_count <= bank_load ? 3'd1 : bank_count + 1'b1;
    end
  end

  wire [2:0] bank_step = bank_load ? 3'd0 : bank_count;
  wire bank_reload = !bank_load && (bank_count == 3'd7);

  // Phase offset of each lane's first delay: 10, 3 and -4 spacings
  reg [31:0] bank_base[0:LANES-1];
  reg [31:0] bank_spacing_q;

  always @(posedge clk) begin
    bank_spacing_q <= bank_spacing;
    bank_base[0]   <= {bank_spacing[28:0], 3'd0} + {bank_spacing[30:0], 1'b0};
    bank_base[1]   <= {bank_spacing[30:0], 1'b0} + bank_spacing;
    bank_base[2]   <= 32'd0 - {bank_spacing[29:0], 2'd0};
  end

  // Lanes
  wire [      LANES-1:0] lane_dump_valid;
  wire [    5*LANES-1:0] lane_dump_delay;
  wire [SUM_W*LANES-1:0] lane_dump_sr;
  wire [SUM_W*LANES-1:0] lane_dump_si;
  wire [      LANES-1:0] lane_dump_sat;
  // Only the lane that holds delay 10 counts squares
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   24*LANES-1:0] lane_prompt_chips;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      jnd_codeless_lane #(
          .LANE(gl)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .bank_step        (bank_step),
          .bank_valid       (bank_valid),
          .bank_start       (bank_start),
          .bank_dump        (bank_dump),
          .bank_pp          (bank_pp),
          .bank_wi          (bank_wi),
          .bank_wq          (bank_wq),
          .bank_sc_half     (bank_sc_half),
          .bank_cos         (bank_cos),
          .bank_chip_shift  (bank_chip_shift),
          .bank_spacing     (bank_spacing_q),
          .bank_offset_base (bank_base[gl]),
          .bank_reload      (bank_reload),
          .lane_dump_valid  (lane_dump_valid[gl]),
          .lane_dump_delay  (lane_dump_delay[5*gl+:5]),
          .lane_dump_sr     (lane_dump_sr[SUM_W*gl+:SUM_W]),
          .lane_dump_si     (lane_dump_si[SUM_W*gl+:SUM_W]),
          .lane_dump_sat    (lane_dump_sat[gl]),
          .lane_prompt_chips(lane_prompt_chips[24*gl+:24])
      );
    end
  endgenerate

  // Dump buffer
  reg [SUM_W-1:0] bank_buf_sr[0:MON_DELAYS-1];
  reg [SUM_W-1:0] bank_buf_si[0:MON_DELAYS-1];
  reg [MON_DELAYS-1:0] bank_buf_sat;
  integer lane;

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_dump_valid[lane]) begin
        bank_buf_sr[lane_dump_delay[5*lane+:5]]  <= lane_dump_sr[SUM_W*lane+:SUM_W];
        bank_buf_si[lane_dump_delay[5*lane+:5]]  <= lane_dump_si[SUM_W*lane+:SUM_W];
        bank_buf_sat[lane_dump_delay[5*lane+:5]] <= lane_dump_sat[lane];
      end
    end
  end

  // Read by constant indices, delay 0 for indices past the last delay
  reg [SUM_W-1:0] bank_rd_sr_mux;
  reg [SUM_W-1:0] bank_rd_si_mux;
  integer delay;

  always @(*) begin
    bank_rd_sr_mux = bank_buf_sr[0];
    bank_rd_si_mux = bank_buf_si[0];
    for (delay = 1; delay < MON_DELAYS; delay = delay + 1) begin
      if (bank_rd_delay == delay[4:0]) begin
        bank_rd_sr_mux = bank_buf_sr[delay];
        bank_rd_si_mux = bank_buf_si[delay];
      end
    end
  end

  assign bank_rd_sr  = bank_rd_sr_mux;
  assign bank_rd_si  = bank_rd_si_mux;
  assign bank_rd_sat = |(bank_buf_sat & ({{(MON_DELAYS - 1) {1'b0}}, 1'b1} << bank_rd_delay));

  // Bit length of the largest sum: OR of x, or of -x - 1 for negative x
  function [SUM_W-1:0] magnitude_bits;
    input [SUM_W-1:0] value;
    begin
      magnitude_bits = value[SUM_W-1] ? ~value : value;
    end
  endfunction

  reg [SUM_W-1:0] bank_or_terms;

  always @(*) begin
    bank_or_terms = {SUM_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane_dump_valid[lane]) begin
        bank_or_terms = bank_or_terms | magnitude_bits(lane_dump_sr[SUM_W*lane+:SUM_W]) |
            magnitude_bits(lane_dump_si[SUM_W*lane+:SUM_W]);
      end
    end
  end

  wire bank_first_write = lane_dump_valid[0] && (lane_dump_delay[4:0] == 5'd0);
  wire bank_prompt_write = lane_dump_valid[1] && (lane_dump_delay[9:5] == PROMPT_DELAY);
  wire bank_last_write = lane_dump_valid[2] && (lane_dump_delay[14:10] == LAST_DELAY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_dump_done  <= 1'b0;
      bank_dump_or    <= {SUM_W{1'b0}};
      bank_dump_chips <= 24'd0;
    end else begin
      bank_dump_done <= bank_last_write;
      if (bank_first_write) begin
        bank_dump_or <= bank_or_terms;
      end else if (|lane_dump_valid) begin
        bank_dump_or <= bank_dump_or | bank_or_terms;
      end
      if (bank_prompt_write) begin
        bank_dump_chips <= lane_prompt_chips[24+:24];
      end
    end
  end

endmodule
