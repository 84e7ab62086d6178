// Integration counting of the eight slots. Each slot keeps free-running
// secondary positions and epoch counts for pilot and data, which the offsets
// turn into effective positions in stage 1. On an epoch edge, which the code
// generator reports in stage 4, an integration ends when its count reaches its
// length or its effective position comes back to 0. The unit also counts the
// samples between pilot dumps, which must not fall below the spacing limits,
// and marks the samples that begin a primary epoch.
module jnd_engine_count (
    clk,
    rst_n,
    eng_slot_s0,
    eng_start_s0,
    eng_clear_s0,
    eng_reload_s0,
    eng_pilot_len_field_s0,
    eng_data_len_field_s0,
    eng_pilot_red_s0,
    eng_data_red_s0,
    eng_active_s4,
    eng_start_s4,
    eng_clear_s4,
    eng_reload_s4,
    eng_slot_s4,
    eng_ctx_cfg_s4,
    eng_ctx_long_s4,
    eng_active_s5,
    eng_slot_s5,
    cg_epoch,
    eng_dumped_s0,
    eng_pilot_eff_s2,
    eng_data_eff_s2,
    eng_pilot_eff_s4,
    eng_epoch_begin_s4,
    eng_pilot_fresh_s4,
    eng_data_fresh_s4,
    eng_pilot_done_s5,
    eng_dump_s6,
    eng_pilot_done_s6,
    eng_data_done_s6,
    eng_data_full_s6,
    eng_first_s6,
    eng_pilot_pos_s6,
    eng_data_pos_s6,
    eng_pilot_int_s6,
    eng_data_int_s6,
    eng_spacing_short_s6,
    eng_spacing_sync_s6
);

  `include "jnd_defs.vh"

  // The sample count between pilot dumps saturates above the larger limit
  localparam integer SPACING_W = $clog2(SYNC_SPACING_MIN + 1);
  localparam [SPACING_W-1:0] SPACING_MAX = {SPACING_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire eng_start_s0;
  input wire eng_clear_s0;
  input wire eng_reload_s0;
  input wire [SEC_LEN_W-1:0] eng_pilot_len_field_s0;
  input wire [SEC_LEN_W-1:0] eng_data_len_field_s0;
  input wire [SEC_POS_W-1:0] eng_pilot_red_s0;
  input wire [SEC_POS_W-1:0] eng_data_red_s0;
  input wire eng_active_s4;
  input wire eng_start_s4;
  input wire eng_clear_s4;
  input wire eng_reload_s4;
  input wire [SLOT_W-1:0] eng_slot_s4;
  // Only the integration length fields of the configuration are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] eng_ctx_cfg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire eng_ctx_long_s4;
  input wire eng_active_s5;
  input wire [SLOT_W-1:0] eng_slot_s5;
  input wire cg_epoch;
  output wire eng_dumped_s0;
  output reg [SEC_POS_W-1:0] eng_pilot_eff_s2;
  output reg [SEC_POS_W-1:0] eng_data_eff_s2;
  output reg [SEC_POS_W-1:0] eng_pilot_eff_s4;
  output wire eng_epoch_begin_s4;
  output wire eng_pilot_fresh_s4;
  output wire eng_data_fresh_s4;
  output reg eng_pilot_done_s5;
  output reg eng_dump_s6;
  output reg eng_pilot_done_s6;
  output reg eng_data_done_s6;
  output reg eng_data_full_s6;
  output reg eng_first_s6;
  output reg [SEC_POS_W-1:0] eng_pilot_pos_s6;
  output reg [SEC_POS_W-1:0] eng_data_pos_s6;
  output reg [INT_LEN_W-1:0] eng_pilot_int_s6;
  output reg [INT_LEN_W-1:0] eng_data_int_s6;
  output reg eng_spacing_short_s6;
  output reg eng_spacing_sync_s6;

  function [SEC_LEN_W-1:0] sec_length;
    input [SEC_LEN_W-1:0] field;
    begin
      sec_length = ((field == 8'd0) || (field > 8'd128)) ? 8'd128 : field;
    end
  endfunction

  // Integration length in epochs: 1 in the short stage, else 1 to 20
  function [INT_LEN_W-1:0] int_length;
    input long_stage;
    input [INT_LEN_W-1:0] field;
    begin
      if (!long_stage || (field == 5'd0)) begin
        int_length = 5'd1;
      end else if (field > INT_LEN_MAX[INT_LEN_W-1:0]) begin
        int_length = INT_LEN_MAX[INT_LEN_W-1:0];
      end else begin
        int_length = field;
      end
    end
  endfunction

  // Per-slot positions, counts and flags
  reg [SEC_POS_W-1:0] eng_slot_pilot_free[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] eng_slot_data_free[0:SLOTS_PER_ENGINE-1];
  reg [INT_LEN_W-1:0] eng_slot_pilot_count[0:SLOTS_PER_ENGINE-1];
  reg [INT_LEN_W-1:0] eng_slot_data_count[0:SLOTS_PER_ENGINE-1];
  reg [SPACING_W-1:0] eng_slot_spacing[0:SLOTS_PER_ENGINE-1];
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_pilot_dump;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_data_dump;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_first;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_epoch_next;

  assign eng_dumped_s0 = eng_slot_pilot_dump[eng_slot_s0];

  // Stage 0 to 1: a start clears the positions, any reload or commit the counts
  reg [SEC_LEN_W-1:0] eng_pilot_len_field_s1;
  reg [SEC_LEN_W-1:0] eng_data_len_field_s1;
  reg [SEC_POS_W-1:0] eng_pilot_red_s1;
  reg [SEC_POS_W-1:0] eng_data_red_s1;
  reg [SEC_POS_W-1:0] eng_pilot_free_s1;
  reg [SEC_POS_W-1:0] eng_data_free_s1;
  reg [INT_LEN_W-1:0] eng_pilot_count_s1;
  reg [INT_LEN_W-1:0] eng_data_count_s1;
  reg eng_first_s1;

  always @(posedge clk) begin
    eng_pilot_len_field_s1 <= eng_pilot_len_field_s0;
    eng_data_len_field_s1 <= eng_data_len_field_s0;
    eng_pilot_red_s1 <= eng_pilot_red_s0;
    eng_data_red_s1 <= eng_data_red_s0;
    eng_pilot_free_s1 <= eng_start_s0 ? {SEC_POS_W{1'b0}} : eng_slot_pilot_free[eng_slot_s0];
    eng_data_free_s1 <= eng_start_s0 ? {SEC_POS_W{1'b0}} : eng_slot_data_free[eng_slot_s0];
    eng_pilot_count_s1 <= eng_clear_s0 ? {INT_LEN_W{1'b0}} : eng_slot_pilot_count[eng_slot_s0];
    eng_data_count_s1 <= eng_clear_s0 ? {INT_LEN_W{1'b0}} : eng_slot_data_count[eng_slot_s0];
    eng_first_s1 <= eng_reload_s0 || eng_slot_first[eng_slot_s0];
  end

  // Stage 1: effective positions
  wire [SEC_LEN_W-1:0] eng_pilot_len_s1 = sec_length(eng_pilot_len_field_s1);
  wire [SEC_LEN_W-1:0] eng_data_len_s1 = sec_length(eng_data_len_field_s1);
  wire [SEC_LEN_W-1:0] eng_pilot_sum_s1 = {1'b0, eng_pilot_free_s1} + {1'b0, eng_pilot_red_s1};
  wire [SEC_LEN_W-1:0] eng_data_sum_s1 = {1'b0, eng_data_free_s1} + {1'b0, eng_data_red_s1};
  wire [SEC_POS_W-1:0] eng_pilot_wrap_s1 = eng_pilot_sum_s1[SEC_POS_W-1:0] -
      eng_pilot_len_s1[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] eng_data_wrap_s1 = eng_data_sum_s1[SEC_POS_W-1:0] -
      eng_data_len_s1[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] eng_pilot_eff_s1 = (eng_pilot_sum_s1 >= eng_pilot_len_s1) ?
      eng_pilot_wrap_s1 : eng_pilot_sum_s1[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] eng_data_eff_s1 = (eng_data_sum_s1 >= eng_data_len_s1) ?
      eng_data_wrap_s1 : eng_data_sum_s1[SEC_POS_W-1:0];

  reg [SEC_LEN_W-1:0] eng_pilot_len_s2;
  reg [SEC_LEN_W-1:0] eng_data_len_s2;
  reg [SEC_POS_W-1:0] eng_pilot_free_s2;
  reg [SEC_POS_W-1:0] eng_data_free_s2;
  reg [INT_LEN_W-1:0] eng_pilot_count_s2;
  reg [INT_LEN_W-1:0] eng_data_count_s2;
  reg eng_first_s2;

  always @(posedge clk) begin
    eng_pilot_eff_s2 <= eng_pilot_eff_s1;
    eng_data_eff_s2 <= eng_data_eff_s1;
    eng_pilot_len_s2 <= eng_pilot_len_s1;
    eng_data_len_s2 <= eng_data_len_s1;
    eng_pilot_free_s2 <= eng_pilot_free_s1;
    eng_data_free_s2 <= eng_data_free_s1;
    eng_pilot_count_s2 <= eng_pilot_count_s1;
    eng_data_count_s2 <= eng_data_count_s1;
    eng_first_s2 <= eng_first_s1;
  end

  // Stage 2: next positions
  wire [SEC_LEN_W-1:0] eng_pilot_free_inc_s2 = {1'b0, eng_pilot_free_s2} + 1'b1;
  wire [SEC_LEN_W-1:0] eng_data_free_inc_s2 = {1'b0, eng_data_free_s2} + 1'b1;
  wire [SEC_LEN_W-1:0] eng_pilot_eff_inc_s2 = {1'b0, eng_pilot_eff_s2} + 1'b1;
  wire [SEC_LEN_W-1:0] eng_data_eff_inc_s2 = {1'b0, eng_data_eff_s2} + 1'b1;

  reg [SEC_POS_W-1:0] eng_pilot_eff_s3;
  reg [SEC_POS_W-1:0] eng_data_eff_s3;
  reg [SEC_POS_W-1:0] eng_pilot_eff_next_s3;
  reg [SEC_POS_W-1:0] eng_data_eff_next_s3;
  reg [SEC_POS_W-1:0] eng_pilot_free_next_s3;
  reg [SEC_POS_W-1:0] eng_data_free_next_s3;
  reg [SEC_POS_W-1:0] eng_pilot_free_s3;
  reg [SEC_POS_W-1:0] eng_data_free_s3;
  reg [INT_LEN_W-1:0] eng_pilot_count_s3;
  reg [INT_LEN_W-1:0] eng_data_count_s3;
  reg eng_first_s3;

  always @(posedge clk) begin
    eng_pilot_eff_s3 <= eng_pilot_eff_s2;
    eng_data_eff_s3 <= eng_data_eff_s2;
    eng_pilot_eff_next_s3 <= (eng_pilot_eff_inc_s2 == eng_pilot_len_s2) ? {SEC_POS_W{1'b0}} :
        eng_pilot_eff_inc_s2[SEC_POS_W-1:0];
    eng_data_eff_next_s3 <= (eng_data_eff_inc_s2 == eng_data_len_s2) ? {SEC_POS_W{1'b0}} :
        eng_data_eff_inc_s2[SEC_POS_W-1:0];
    eng_pilot_free_next_s3 <= (eng_pilot_free_inc_s2 == eng_pilot_len_s2) ? {SEC_POS_W{1'b0}} :
        eng_pilot_free_inc_s2[SEC_POS_W-1:0];
    eng_data_free_next_s3 <= (eng_data_free_inc_s2 == eng_data_len_s2) ? {SEC_POS_W{1'b0}} :
        eng_data_free_inc_s2[SEC_POS_W-1:0];
    eng_pilot_free_s3 <= eng_pilot_free_s2;
    eng_data_free_s3 <= eng_data_free_s2;
    eng_pilot_count_s3 <= eng_pilot_count_s2;
    eng_data_count_s3 <= eng_data_count_s2;
    eng_first_s3 <= eng_first_s2;
  end

  reg [SEC_POS_W-1:0] eng_data_eff_s4;
  reg [SEC_POS_W-1:0] eng_pilot_eff_next_s4;
  reg [SEC_POS_W-1:0] eng_data_eff_next_s4;
  reg [SEC_POS_W-1:0] eng_pilot_free_next_s4;
  reg [SEC_POS_W-1:0] eng_data_free_next_s4;
  reg [SEC_POS_W-1:0] eng_pilot_free_s4;
  reg [SEC_POS_W-1:0] eng_data_free_s4;
  reg [INT_LEN_W-1:0] eng_pilot_count_s4;
  reg [INT_LEN_W-1:0] eng_data_count_s4;
  reg eng_first_s4;

  always @(posedge clk) begin
    eng_pilot_eff_s4 <= eng_pilot_eff_s3;
    eng_data_eff_s4 <= eng_data_eff_s3;
    eng_pilot_eff_next_s4 <= eng_pilot_eff_next_s3;
    eng_data_eff_next_s4 <= eng_data_eff_next_s3;
    eng_pilot_free_next_s4 <= eng_pilot_free_next_s3;
    eng_data_free_next_s4 <= eng_data_free_next_s3;
    eng_pilot_free_s4 <= eng_pilot_free_s3;
    eng_data_free_s4 <= eng_data_free_s3;
    eng_pilot_count_s4 <= eng_pilot_count_s3;
    eng_data_count_s4 <= eng_data_count_s3;
    eng_first_s4 <= eng_first_s3;
  end

  // Stage 4: integration ends on the epoch edge
  wire [INT_LEN_W-1:0] eng_pilot_int_s4 = int_length(
      eng_ctx_long_s4, eng_ctx_cfg_s4[CFG_PILOT_LEN_LSB+:INT_LEN_W]
  );
  wire [INT_LEN_W-1:0] eng_data_int_s4 = int_length(
      eng_ctx_long_s4, eng_ctx_cfg_s4[CFG_DATA_LEN_LSB+:INT_LEN_W]
  );
  wire [INT_LEN_W-1:0] eng_pilot_count_inc_s4 = eng_pilot_count_s4 + 1'b1;
  wire [INT_LEN_W-1:0] eng_data_count_inc_s4 = eng_data_count_s4 + 1'b1;
  wire eng_new_epoch_s4 = eng_active_s4 && cg_epoch;
  wire eng_pilot_done_s4 = eng_new_epoch_s4 && ((eng_pilot_count_inc_s4 >= eng_pilot_int_s4) ||
      (eng_pilot_eff_next_s4 == {SEC_POS_W{1'b0}}));
  wire eng_data_done_s4 = eng_new_epoch_s4 && ((eng_data_count_inc_s4 >= eng_data_int_s4) ||
      (eng_data_eff_next_s4 == {SEC_POS_W{1'b0}}));
  wire eng_data_full_s4 = eng_data_done_s4 && (eng_data_count_inc_s4 == eng_data_int_s4);

  // Accumulators that completed on the last sample start again from zero
  assign eng_pilot_fresh_s4 = eng_clear_s4 || eng_slot_pilot_dump[eng_slot_s4];
  assign eng_data_fresh_s4  = eng_clear_s4 || eng_slot_data_dump[eng_slot_s4];

  // A start begins an epoch at chip 0, and so does the sample after an epoch edge
  assign eng_epoch_begin_s4 = eng_start_s4 || eng_slot_epoch_next[eng_slot_s4];

  // Samples since the last pilot dump, this one included
  wire [SPACING_W-1:0] eng_spacing_base_s4 = eng_reload_s4 ? {SPACING_W{1'b0}} :
      eng_slot_spacing[eng_slot_s4];
  wire [SPACING_W-1:0] eng_spacing_s4 = (eng_spacing_base_s4 == SPACING_MAX) ?
      SPACING_MAX : eng_spacing_base_s4 + 1'b1;

  reg eng_data_done_s5;
  reg eng_data_full_s5;
  reg eng_first_s5;
  reg [SEC_POS_W-1:0] eng_pilot_pos_s5;
  reg [SEC_POS_W-1:0] eng_data_pos_s5;
  reg [INT_LEN_W-1:0] eng_pilot_int_s5;
  reg [INT_LEN_W-1:0] eng_data_int_s5;
  reg [SPACING_W-1:0] eng_spacing_s5;

  always @(posedge clk) begin
    eng_pilot_done_s5 <= eng_pilot_done_s4;
    eng_data_done_s5 <= eng_data_done_s4;
    eng_data_full_s5 <= eng_data_full_s4;
    eng_first_s5 <= eng_first_s4;
    eng_pilot_pos_s5 <= eng_pilot_eff_s4;
    eng_data_pos_s5 <= eng_data_eff_s4;
    eng_pilot_int_s5 <= eng_pilot_int_s4;
    eng_data_int_s5 <= eng_data_int_s4;
    eng_spacing_s5 <= eng_spacing_s4;
  end

  // Stage 5: the spacing compares
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_dump_s6 <= 1'b0;
    end else begin
      eng_dump_s6 <= eng_active_s5 && (eng_pilot_done_s5 || eng_data_done_s5);
    end
  end

  always @(posedge clk) begin
    eng_pilot_done_s6 <= eng_pilot_done_s5;
    eng_data_done_s6 <= eng_data_done_s5;
    eng_data_full_s6 <= eng_data_full_s5;
    eng_first_s6 <= eng_first_s5 && eng_pilot_done_s5;
    eng_pilot_pos_s6 <= eng_pilot_pos_s5;
    eng_data_pos_s6 <= eng_data_pos_s5;
    eng_pilot_int_s6 <= eng_pilot_int_s5;
    eng_data_int_s6 <= eng_data_int_s5;
    eng_spacing_short_s6 <= (eng_spacing_s5 < DUMP_SPACING_MIN[SPACING_W-1:0]);
    eng_spacing_sync_s6 <= (eng_spacing_s5 < SYNC_SPACING_MIN[SPACING_W-1:0]);
  end

  // Write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_slot_pilot_dump <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_data_dump <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_first <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_epoch_next <= {SLOTS_PER_ENGINE{1'b0}};
    end else begin
      if (eng_active_s4) begin
        eng_slot_pilot_dump[eng_slot_s4] <= eng_pilot_done_s4;
        eng_slot_data_dump[eng_slot_s4]  <= eng_data_done_s4;
        eng_slot_epoch_next[eng_slot_s4] <= cg_epoch;
      end
      if (eng_active_s5) begin
        eng_slot_first[eng_slot_s5] <= eng_first_s5 && !eng_pilot_done_s5;
      end
    end
  end

  always @(posedge clk) begin
    if (eng_active_s4) begin
      eng_slot_pilot_free[eng_slot_s4] <= eng_new_epoch_s4 ? eng_pilot_free_next_s4 :
          eng_pilot_free_s4;
      eng_slot_data_free[eng_slot_s4] <= eng_new_epoch_s4 ? eng_data_free_next_s4 :
          eng_data_free_s4;
      eng_slot_pilot_count[eng_slot_s4] <= !eng_new_epoch_s4 ? eng_pilot_count_s4 :
          eng_pilot_done_s4 ? {INT_LEN_W{1'b0}} : eng_pilot_count_inc_s4;
      eng_slot_data_count[eng_slot_s4] <= !eng_new_epoch_s4 ? eng_data_count_s4 :
          eng_data_done_s4 ? {INT_LEN_W{1'b0}} : eng_data_count_inc_s4;
      eng_slot_spacing[eng_slot_s4] <= eng_pilot_done_s4 ? {SPACING_W{1'b0}} : eng_spacing_s4;
    end
  end

endmodule
