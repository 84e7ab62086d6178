// Adaptive notch of one input: two sections in cascade, section 0 first,
// with their register slice. Settings written by the host take effect two
// sample periods after the write response, and a frequency write is loaded
// one period earlier, because each section works out the coefficients of a
// sample during the period before it.
module jnd_notch #(
    parameter integer INPUT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tb_tick,
    input  wire [ 5:0] blank_out_i,
    input  wire [ 5:0] blank_out_q,
    input  wire        blank_out_flag,
    input  wire        unit_req_valid,
    input  wire [ 1:0] unit_req_sel,
    input  wire        unit_req_write,
    // Byte lanes of the address are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 7:0] unit_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] unit_req_wdata,
    output reg         notch_rsp_valid,
    output reg         notch_rsp_err,
    output reg  [31:0] notch_rsp_rdata,
    output wire [ 5:0] notch_out_i,
    output wire [ 5:0] notch_out_q,
    output wire        notch_out_flag
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam [1:0] SEL_NOTCH = 2'd2;
  localparam [2:0] SLICE = INPUT[2:0];
  localparam integer CTRL_W = 1 + NOTCH_RADIUS_W + NOTCH_STEP_W;
  localparam [NOTCH_RADIUS_W-1:0] RADIUS_LOW = NOTCH_RADIUS_MIN[NOTCH_RADIUS_W-1:0];
  localparam [NOTCH_RADIUS_W-1:0] RADIUS_HIGH = NOTCH_RADIUS_MAX[NOTCH_RADIUS_W-1:0];
  localparam integer PH_SETTINGS = 7;

  // Phase steps as a one-hot ring, aligned on every tick
  reg [7:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 8'd1;
    end else if (tb_tick) begin
      step_q <= 8'd2;
    end else begin
      step_q <= {step_q[6:0], step_q[7]};
    end
  end

  // Register access: word [3] is unmapped, [2] selects the section and [1]
  // the frequency
  wire                    req_hit;
  wire                    req_mapped;
  wire                    req_section;
  wire                    req_freq;
  reg  [            31:0] ctrl_read_q [0:NOTCH_SECTIONS-1];
  wire [NOTCH_FREQ_W-1:0] section_freq[0:NOTCH_SECTIONS-1];

  assign req_hit = unit_req_valid && unit_req_sel == SEL_NOTCH &&
      unit_req_addr[UNIT_ADDR_W-1:UNIT_SLICE_W] == SLICE;
  assign req_mapped = !unit_req_addr[4];
  assign req_section = unit_req_addr[3];
  assign req_freq = unit_req_addr[2];

  // The answer follows the request by one cycle and the host's write
  // response by two, and a write is committed in the response cycle.
  reg        answer_write_q;
  reg        answer_section_q;
  reg        answer_freq_q;
  reg [31:0] answer_data_q;
  reg        commit_valid_q;
  reg        commit_section_q;
  reg        commit_freq_q;
  reg [31:0] commit_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_rsp_valid  <= 1'b0;
      notch_rsp_err    <= 1'b0;
      notch_rsp_rdata  <= 32'd0;
      answer_write_q   <= 1'b0;
      answer_section_q <= 1'b0;
      answer_freq_q    <= 1'b0;
      answer_data_q    <= 32'd0;
      commit_valid_q   <= 1'b0;
      commit_section_q <= 1'b0;
      commit_freq_q    <= 1'b0;
      commit_data_q    <= 32'd0;
      ctrl_read_q[0]   <= 32'd0;
      ctrl_read_q[1]   <= 32'd0;
    end else begin
      notch_rsp_valid <= req_hit;
      notch_rsp_err   <= req_hit && !req_mapped;
      notch_rsp_rdata <= 32'd0;
      if (req_hit && req_mapped && !unit_req_write) begin
        notch_rsp_rdata <= req_freq ? section_freq[req_section] : ctrl_read_q[req_section];
      end
      if (req_hit && req_mapped && unit_req_write && !req_freq) begin
        ctrl_read_q[req_section] <= unit_req_wdata & NOTCH_CTRL_MASK;
      end
      answer_write_q   <= req_hit && req_mapped && unit_req_write;
      answer_section_q <= req_section;
      answer_freq_q    <= req_freq;
      answer_data_q    <= unit_req_wdata;
      commit_valid_q   <= answer_write_q;
      commit_section_q <= answer_section_q;
      commit_freq_q    <= answer_freq_q;
      commit_data_q    <= answer_data_q;
    end
  end

  // Sections
  wire [CS_W-1:0] chain_i   [0:NOTCH_SECTIONS];
  wire [CS_W-1:0] chain_q   [0:NOTCH_SECTIONS];
  wire            chain_flag[0:NOTCH_SECTIONS];

  assign chain_i[0]    = blank_out_i;
  assign chain_q[0]    = blank_out_q;
  assign chain_flag[0] = blank_out_flag;

  genvar section;
  generate
    for (section = 0; section < NOTCH_SECTIONS; section = section + 1) begin : g_section
      wire                      commit_ctrl;
      wire                      commit_freq;
      reg  [        CTRL_W-1:0] ctrl_pending_q;
      reg  [        CTRL_W-1:0] ctrl_stage_q;
      reg                       enable_q;
      reg  [NOTCH_RADIUS_W-1:0] radius_q;
      reg  [  NOTCH_STEP_W-1:0] step_size_q;
      reg                       freq_pending_q;
      reg  [  NOTCH_FREQ_W-1:0] freq_value_q;
      wire [        CTRL_W-1:0] ctrl_next;
      wire [NOTCH_RADIUS_W-1:0] radius_field;
      wire                      freq_load;
      wire [  NOTCH_FREQ_W-1:0] freq_value;

      assign commit_ctrl = commit_valid_q && commit_section_q == section && !commit_freq_q;
      assign commit_freq = commit_valid_q && commit_section_q == section && commit_freq_q;
      assign ctrl_next = commit_ctrl ? {
        commit_data_q[NOTCH_CTRL_EN],
        commit_data_q[NOTCH_RADIUS_LSB+:NOTCH_RADIUS_W],
        commit_data_q[NOTCH_STEP_LSB+:NOTCH_STEP_W]
      } : ctrl_pending_q;
      assign radius_field = ctrl_stage_q[NOTCH_STEP_W+:NOTCH_RADIUS_W];
      assign freq_load = step_q[PH_SETTINGS] && (freq_pending_q || commit_freq);
      assign freq_value = commit_freq ? commit_data_q : freq_value_q;

      // Committed in period m: staged at the end of m, active from m + 2
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl_pending_q <= {CTRL_W{1'b0}};
          ctrl_stage_q   <= {CTRL_W{1'b0}};
          enable_q       <= 1'b0;
          radius_q       <= RADIUS_LOW;
          step_size_q    <= {NOTCH_STEP_W{1'b0}};
          freq_pending_q <= 1'b0;
          freq_value_q   <= {NOTCH_FREQ_W{1'b0}};
        end else begin
          ctrl_pending_q <= ctrl_next;
          if (step_q[PH_SETTINGS]) begin
            ctrl_stage_q <= ctrl_next;
            enable_q <= ctrl_stage_q[CTRL_W-1];
            radius_q <= (radius_field < RADIUS_LOW) ? RADIUS_LOW :
                (radius_field > RADIUS_HIGH) ? RADIUS_HIGH : radius_field;
            step_size_q <= ctrl_stage_q[NOTCH_STEP_W-1:0];
            freq_pending_q <= 1'b0;
          end else if (commit_freq) begin
            freq_pending_q <= 1'b1;
            freq_value_q   <= commit_data_q;
          end
        end
      end

      jnd_notch_section u_section (
          .clk           (clk),
          .rst_n         (rst_n),
          .notch_step    (step_q),
          .sec_in_i      (chain_i[section]),
          .sec_in_q      (chain_q[section]),
          .sec_in_flag   (chain_flag[section]),
          .sec_enable    (enable_q),
          .sec_radius    (radius_q),
          .sec_step      (step_size_q),
          .sec_freq_load (freq_load),
          .sec_freq_value(freq_value),
          .sec_out_i     (chain_i[section+1]),
          .sec_out_q     (chain_q[section+1]),
          .sec_out_flag  (chain_flag[section+1]),
          .sec_freq      (section_freq[section])
      );
    end
  endgenerate

  assign notch_out_i    = chain_i[NOTCH_SECTIONS];
  assign notch_out_q    = chain_q[NOTCH_SECTIONS];
  assign notch_out_flag = chain_flag[NOTCH_SECTIONS];

endmodule
