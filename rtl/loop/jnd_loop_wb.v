// Cycle 99 of an issue: the update to the engines, the symbol record, the
// state write-back and the loss, fallback and sync events, all registered once. Values
// of cycle 3 that only this stage reads wait here in 16-entry arrays.
module jnd_loop_wb #(
    parameter integer UP_WIDTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Issue valid and tag of every cycle, of which this unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 99:0] wb_valid,
    input wire [399:0] wb_tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  5:0] dp_ch_s99,

    // Issue values in cycle 3
    input wire [ 47:0] dp_seed_s3,
    input wire         dp_data_done_s3,
    input wire         dp_data_full_s3,
    input wire [  6:0] dp_ppos_s3,
    input wire [  6:0] dp_dpos_s3,
    input wire [  2:0] dp_profile_s3,
    input wire         dp_bit_sync_s3,
    input wire [  7:0] dp_sec_plen_s3,
    input wire [  7:0] dp_sec_dlen_s3,
    input wire [  5:0] dp_entry_s3,
    input wire [127:0] dp_sym_s3,
    input wire [ 15:0] disc_i16_s6,
    input wire [ 15:0] disc_q16_s6,

    // Ladder, filters and lock statistics of the issue
    input wire [  1:0] ladder_state_s99,
    input wire [  7:0] ladder_count_s99,
    input wire [  7:0] ladder_fill_s99,
    input wire [127:0] ladder_hp_s99,
    input wire [127:0] ladder_hd_s99,
    input wire         ladder_prev_s99,
    input wire         ladder_spol_s99,
    input wire [  6:0] ladder_spoff_s99,
    input wire [  6:0] ladder_sdoff_s99,
    input wire         ladder_loss_s99,
    input wire         ladder_launch_s99,
    input wire [ 15:0] ladder_status_s99,
    input wire [ 15:0] ladder_stage_s99,
    input wire         ladder_pilot_s99,
    input wire [  6:0] ladder_poff_s99,
    input wire [  6:0] ladder_doff_s99,
    input wire [  7:0] ladder_gen_s99,
    input wire         ladder_ddu_s99,
    input wire [  7:0] ladder_dn_s99,
    input wire         ladder_fallback_s99,
    input wire [ 47:0] flt_carr_out,
    input wire [ 31:0] flt_code_out,
    input wire [ 63:0] flt_f1_next,
    input wire [ 63:0] flt_f2_next,
    input wire [ 63:0] flt_c_next,
    input wire [ 31:0] lock_ld_next,
    input wire [ 31:0] lock_lp_next,
    input wire [ 31:0] lock_ca_next,
    input wire [ 31:0] lock_cw_next,

    output reg                 upd_valid,
    output reg  [UP_WIDTH-1:0] upd_data,
    output reg                 sym_valid,
    output reg  [       127:0] sym_data,
    output reg                 dp_wr_valid,
    output reg  [         5:0] dp_wr_ch,
    output reg  [       767:0] dp_wr_data,
    output reg                 loop_lock_loss,
    output wire [         5:0] loop_lock_loss_ch,
    output reg                 loop_dd_fallback,
    output wire [         5:0] loop_dd_fallback_ch,
    output reg                 dp_sync_launch,
    output reg                 dp_sync_clear,
    output wire [         5:0] dp_sync_launch_ch
);

  `include "jnd_defs.vh"

  wire [3:0] wb_tag16[0:99];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 100; tag_index = tag_index + 1) begin : g_tag
      assign wb_tag16[tag_index] = wb_tag_flat[tag_index*4+:4];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Cycles 3 and 5: values of the issue
  reg [47:0] lp_seed_tag_s4[0:15];
  reg [47:0] lp_seed_s4;
  reg [47:0] lp_seed_s99;
  reg lp_ddone_tag_s4[0:15];
  reg lp_ddone_s4;
  reg lp_ddone_s99;
  reg lp_dfull_tag_s4[0:15];
  reg lp_dfull_s4;
  reg lp_dfull_s99;
  reg [6:0] lp_ppos_tag_s4[0:15];
  reg [6:0] lp_ppos_s4;
  reg [6:0] lp_ppos_s99;
  reg [6:0] lp_dpos_tag_s4[0:15];
  reg [6:0] lp_dpos_s4;
  reg [6:0] lp_dpos_s99;
  reg [2:0] lp_prof_tag_s4[0:15];
  reg [2:0] lp_prof_s4;
  reg [2:0] lp_prof_s99;
  reg lp_bit_sync_tag_s4[0:15];
  reg lp_bit_sync_s4;
  reg lp_bit_sync_s99;
  reg [7:0] lp_plen_tag_s4[0:15];
  reg [7:0] lp_plen_s4;
  // The state word keeps seven bits of each length, with 0 for 128
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] lp_plen_s99;
  reg [7:0] lp_dlen_s99;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] lp_dlen_tag_s4[0:15];
  reg [7:0] lp_dlen_s4;
  reg [5:0] lp_entry_tag_s4[0:15];
  reg [5:0] lp_entry_s4;
  reg [5:0] lp_entry_s99;
  reg [127:0] lp_sym_tag_s4[0:15];
  reg [127:0] lp_sym_s4;
  reg [127:0] lp_sym_s99;
  reg [15:0] lp_i16_tag_s6[0:15];
  reg [15:0] lp_i16_s99;
  reg [15:0] lp_q16_tag_s6[0:15];
  reg [15:0] lp_q16_s99;

  always @(posedge clk) begin
    if (wb_valid[3]) begin
      lp_seed_s4 <= dp_seed_s3;
      lp_ddone_s4 <= dp_data_done_s3;
      lp_dfull_s4 <= dp_data_full_s3;
      lp_ppos_s4 <= dp_ppos_s3;
      lp_dpos_s4 <= dp_dpos_s3;
      lp_prof_s4 <= dp_profile_s3;
      lp_bit_sync_s4 <= dp_bit_sync_s3;
      lp_plen_s4 <= dp_sec_plen_s3;
      lp_dlen_s4 <= dp_sec_dlen_s3;
      lp_entry_s4 <= dp_entry_s3;
      lp_sym_s4 <= dp_sym_s3;
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 99: update, symbol, state write and events
  reg [5:0] wb_event_ch_q;
  reg [UP_WIDTH-1:0] wb_upd_next;

  always @(*) begin
    wb_upd_next = {UP_WIDTH{1'b0}};
    wb_upd_next[UP_CHANNEL_LSB+:CHANNEL_W] = dp_ch_s99;
    wb_upd_next[UP_GEN_LSB+:GEN_W] = ladder_gen_s99;
    wb_upd_next[UP_CARR_RATE_LSB+:CARR_RATE_W] = flt_carr_out;
    wb_upd_next[UP_CODE_RATE_LSB+:CODE_RATE_W] = flt_code_out;
    wb_upd_next[UP_STATUS_LSB+:STATUS_W] = ladder_status_s99;
    wb_upd_next[UP_STAGE_VALID] = ladder_stage_s99[15];
    wb_upd_next[UP_PILOT_OFF_LSB+:SEC_POS_W] = ladder_stage_s99[14:8];
    wb_upd_next[UP_DATA_OFF_LSB+:SEC_POS_W] = ladder_stage_s99[7:1];
    wb_upd_next[UP_POLARITY] = ladder_stage_s99[0];
    wb_upd_next[UP_WIPE] = ladder_state_s99[1];
    wb_upd_next[UP_LONG] = ladder_state_s99[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid        <= 1'b0;
      sym_valid        <= 1'b0;
      dp_wr_valid      <= 1'b0;
      loop_lock_loss   <= 1'b0;
      loop_dd_fallback <= 1'b0;
      dp_sync_launch   <= 1'b0;
      dp_sync_clear    <= 1'b0;
    end else begin
      upd_valid <= wb_valid[99] && ladder_pilot_s99;
      sym_valid <= wb_valid[99] && lp_ddone_s99 && lp_dfull_s99 && (ladder_state_s99 == LADDER_LOCKED);
      dp_wr_valid <= wb_valid[99] && ladder_pilot_s99;
      loop_lock_loss <= wb_valid[99] && ladder_loss_s99;
      loop_dd_fallback <= wb_valid[99] && ladder_fallback_s99;
      dp_sync_launch <= wb_valid[99] && ladder_launch_s99;
      dp_sync_clear <= wb_valid[99] && ladder_pilot_s99;
    end
  end

  always @(posedge clk) begin
    if (wb_valid[99]) begin
      upd_data <= wb_upd_next;
      sym_data <= lp_sym_s99;
      dp_wr_ch <= dp_ch_s99;
      wb_event_ch_q <= dp_ch_s99;
      dp_wr_data <= {
        ladder_hd_s99,
        ladder_hp_s99,
        2'd0,
        lp_prof_s99,
        ladder_poff_s99,
        lp_entry_s99,
        lp_dlen_s99[6:0],
        lp_plen_s99[6:0],
        1'b0,
        lp_bit_sync_s99,
        lp_dpos_s99,
        lp_ppos_s99,
        ladder_gen_s99,
        ladder_fill_s99,
        6'd0,
        ladder_count_s99,
        ladder_sdoff_s99,
        ladder_spoff_s99,
        ladder_spol_s99,
        ladder_prev_s99,
        ladder_state_s99,
        lp_q16_s99,
        lp_i16_s99,
        lock_cw_next,
        lock_ca_next,
        lock_lp_next,
        lock_ld_next,
        ladder_dn_s99,
        ladder_ddu_s99,
        ladder_doff_s99,
        lp_seed_s99,
        flt_c_next,
        flt_f2_next,
        flt_f1_next
      };
    end
  end

  assign loop_lock_loss_ch   = wb_event_ch_q;
  assign loop_dd_fallback_ch = wb_event_ch_q;
  assign dp_sync_launch_ch   = wb_event_ch_q;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (wb_valid[4]) begin
      lp_seed_tag_s4[wb_tag16[4]] <= lp_seed_s4;
      lp_ddone_tag_s4[wb_tag16[4]] <= lp_ddone_s4;
      lp_dfull_tag_s4[wb_tag16[4]] <= lp_dfull_s4;
      lp_ppos_tag_s4[wb_tag16[4]] <= lp_ppos_s4;
      lp_dpos_tag_s4[wb_tag16[4]] <= lp_dpos_s4;
      lp_prof_tag_s4[wb_tag16[4]] <= lp_prof_s4;
      lp_bit_sync_tag_s4[wb_tag16[4]] <= lp_bit_sync_s4;
      lp_plen_tag_s4[wb_tag16[4]] <= lp_plen_s4;
      lp_dlen_tag_s4[wb_tag16[4]] <= lp_dlen_s4;
      lp_entry_tag_s4[wb_tag16[4]] <= lp_entry_s4;
      lp_sym_tag_s4[wb_tag16[4]] <= lp_sym_s4;
    end
    if (wb_valid[6]) begin
      lp_i16_tag_s6[wb_tag16[6]] <= disc_i16_s6;
      lp_q16_tag_s6[wb_tag16[6]] <= disc_q16_s6;
    end
    if (wb_valid[98]) begin
      lp_seed_s99 <= lp_seed_tag_s4[wb_tag16[98]];
      lp_ddone_s99 <= lp_ddone_tag_s4[wb_tag16[98]];
      lp_dfull_s99 <= lp_dfull_tag_s4[wb_tag16[98]];
      lp_ppos_s99 <= lp_ppos_tag_s4[wb_tag16[98]];
      lp_dpos_s99 <= lp_dpos_tag_s4[wb_tag16[98]];
      lp_prof_s99 <= lp_prof_tag_s4[wb_tag16[98]];
      lp_bit_sync_s99 <= lp_bit_sync_tag_s4[wb_tag16[98]];
      lp_plen_s99 <= lp_plen_tag_s4[wb_tag16[98]];
      lp_dlen_s99 <= lp_dlen_tag_s4[wb_tag16[98]];
      lp_entry_s99 <= lp_entry_tag_s4[wb_tag16[98]];
      lp_sym_s99 <= lp_sym_tag_s4[wb_tag16[98]];
      lp_i16_s99 <= lp_i16_tag_s6[wb_tag16[98]];
      lp_q16_s99 <= lp_q16_tag_s6[wb_tag16[98]];
    end
  end

endmodule
