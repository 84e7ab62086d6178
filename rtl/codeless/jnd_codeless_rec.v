// Monitor record writer: 26 two-word entries in index order, one in each
// cycle in which the symbol push is free. Entries 1 to 21 are read from the
// dump buffer as they are sent.
module jnd_codeless_rec (
    input wire clk,
    input wire rst_n,

    input wire        rec_start,
    input wire [47:0] rec_n_end,
    input wire [ 5:0] rec_channel,
    input wire [ 7:0] rec_gen,
    input wire [ 4:0] rec_len,
    input wire        rec_first,
    input wire        rec_pll_close,
    input wire        rec_sll_close,
    input wire [47:0] rec_phi,
    input wire [23:0] rec_chips,

    input wire [ 4:0] loop_shift,
    input wire [ 4:0] loop_flags,
    input wire [ 4:0] loop_alarm_mask,
    input wire [15:0] loop_ep16,
    input wire [15:0] loop_es16,
    input wire [29:0] loop_m_prompt,
    input wire [30:0] loop_m_off,
    input wire [34:0] loop_asym,
    input wire [47:0] loop_pll_rate,
    input wire [47:0] loop_pll_phase,
    input wire [31:0] loop_tau,

    output wire [ 4:0] rec_rd_delay,
    input  wire [47:0] rec_rd_sr,
    input  wire [47:0] rec_rd_si,
    input  wire        rec_rd_sat,

    output reg          mon_sym_valid,
    output reg  [127:0] mon_sym_data,
    output wire         mon_sym_first,
    input  wire         mon_sym_ready,

    output wire       rec_busy,
    output reg        rec_taken,
    output reg        mon_ev_alarm,
    output reg  [7:0] rec_next_seq,
    output reg  [4:0] rec_last_flags
);

  `include "jnd_defs.vh"

  localparam [4:0] ENTRY_HEADER = MON_ENTRY_HEADER[4:0];
  localparam [4:0] ENTRY_PLL = MON_ENTRY_PLL[4:0];
  localparam [4:0] ENTRY_SLL = MON_ENTRY_SLL[4:0];
  localparam [4:0] ENTRY_POWER = MON_ENTRY_POWER[4:0];
  localparam integer ENTRY_LAST_INT = MON_ENTRIES - 1;
  localparam [4:0] ENTRY_LAST = ENTRY_LAST_INT[4:0];

  reg        rec_active;
  reg [ 4:0] rec_index;
  reg [ 4:0] rec_out_index;

  // Header of the record being written
  reg [47:0] rec_n_end_q;
  reg [55:0] rec_hdr_field;
  reg [47:0] rec_phi_q;
  reg [ 7:0] rec_seq_q;

  always @(posedge clk) begin
    if (rec_start) begin
      rec_seq_q <= rec_next_seq;
      rec_n_end_q <= rec_n_end;
      rec_phi_q <= rec_phi;
      rec_hdr_field <= {
        rec_chips,
        loop_shift,
        loop_flags,
        rec_sll_close,
        rec_pll_close,
        rec_first,
        rec_len,
        rec_gen,
        rec_channel
      };
    end
  end

  // Entry contents
  assign rec_rd_delay = rec_index - 1'b1;

  reg [47:0] rec_field0;
  reg [55:0] rec_field1;

  always @(*) begin
    rec_field0 = 48'd0;
    rec_field1 = 56'd0;
    if (rec_index == ENTRY_HEADER) begin
      rec_field0 = rec_n_end_q;
      rec_field1 = rec_hdr_field;
    end else if (rec_index < ENTRY_PLL) begin
      rec_field0 = rec_rd_sr;
      rec_field1 = {7'd0, rec_rd_sat, rec_rd_si};
    end else if (rec_index == ENTRY_PLL) begin
      rec_field0 = loop_pll_rate;
      rec_field1 = {8'd0, loop_pll_phase};
    end else if (rec_index == ENTRY_SLL) begin
      rec_field0 = {16'd0, loop_tau};
      rec_field1 = {24'd0, loop_es16, loop_ep16};
    end else if (rec_index == ENTRY_POWER) begin
      rec_field0 = {18'd0, loop_m_prompt};
      rec_field1 = {25'd0, loop_m_off};
    end else begin
      rec_field0 = {{13{loop_asym[34]}}, loop_asym};
      rec_field1 = {8'd0, rec_phi_q};
    end
  end

  wire [63:0] rec_word0 = {REC_TYPE_MONITOR, 3'd0, rec_index, rec_field0};
  wire [63:0] rec_word1 = {rec_seq_q, rec_field1};

  // Output stage
  wire rec_take = mon_sym_valid && mon_sym_ready;
  wire rec_load = rec_active && (!mon_sym_valid || mon_sym_ready);
  wire rec_first_taken = rec_take && (rec_out_index == ENTRY_HEADER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_active     <= 1'b0;
      rec_index      <= 5'd0;
      rec_out_index  <= 5'd0;
      mon_sym_valid  <= 1'b0;
      mon_sym_data   <= 128'd0;
      rec_taken      <= 1'b0;
      mon_ev_alarm   <= 1'b0;
      rec_next_seq   <= 8'd0;
      rec_last_flags <= 5'd0;
    end else begin
      rec_taken    <= rec_first_taken;
      mon_ev_alarm <= rec_first_taken && |(loop_flags & loop_alarm_mask);
      if (rec_first_taken) begin
        rec_next_seq   <= rec_next_seq + 1'b1;
        rec_last_flags <= loop_flags;
      end
      if (rec_start) begin
        rec_active <= 1'b1;
        rec_index  <= 5'd0;
      end else if (rec_load) begin
        mon_sym_valid <= 1'b1;
        mon_sym_data  <= {rec_word1, rec_word0};
        rec_out_index <= rec_index;
        rec_index     <= rec_index + 1'b1;
        if (rec_index == ENTRY_LAST) begin
          rec_active <= 1'b0;
        end
      end else if (rec_take) begin
        mon_sym_valid <= 1'b0;
      end
    end
  end

  assign rec_busy = rec_active || mon_sym_valid;
  assign mon_sym_first = (rec_out_index == ENTRY_HEADER);

endmodule
