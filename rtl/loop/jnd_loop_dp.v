// Loop datapath: one issued dump in, one update, symbol and state write out.
// Issues come at least eight cycles apart, so a plain register holds its value
// for eight cycles; values read later also go into eight-entry arrays indexed by
// a three-bit issue tag and are fetched a cycle before use, and values read more
// than 64 cycles after their write use 16-entry arrays. This module runs the
// tags, captures the state word and the dump, and derives in cycle 3 the values
// of the issue after the pull-in defaults; its submodules do the rest.
module jnd_loop_dp #(
    parameter integer DR_WIDTH = 749,
    parameter integer UP_WIDTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Issue, state and dump
    input wire                dp_issue,
    input wire [         5:0] dp_issue_ch,
    input wire                dp_issue_vflag,
    input wire [       767:0] dp_state_rdata,
    input wire [DR_WIDTH-1:0] dp_dump_data,

    // Profile of the dump
    output wire [  2:0] dp_prof_sel,
    input  wire [511:0] dp_prof_words,

    // Sync engine
    output wire [5:0] dp_sync_ch,
    input  wire       sync_look_done,
    input  wire       sync_look_found,
    input  wire [6:0] sync_look_poff,
    input  wire [6:0] sync_look_doff,
    input  wire       sync_look_pol,
    input  wire [7:0] sync_look_gen,
    input  wire       sync_look_busy,
    output wire       dp_sync_launch,
    output wire       dp_sync_clear,
    output wire [5:0] dp_sync_launch_ch,

    // State write
    output wire         dp_wr_valid,
    output wire [  5:0] dp_wr_ch,
    output wire [767:0] dp_wr_data,

    // Outputs
    output wire                upd_valid,
    output wire [UP_WIDTH-1:0] upd_data,
    output wire                sym_valid,
    output wire [       127:0] sym_data,
    output wire                loop_lock_loss,
    output wire [         5:0] loop_lock_loss_ch,
    output wire                loop_dd_fallback,
    output wire [         5:0] loop_dd_fallback_ch
);

  `include "jnd_defs.vh"

  localparam integer DEPTH = 100;

  // Issue valid and tag pipelines
  // lp_valid[k] and lp_tag16[k] belong to the issue that is in its cycle k
  reg     [DEPTH-1:1] lp_valid_pipe_q;
  wire    [DEPTH-1:0] lp_valid = {lp_valid_pipe_q, dp_issue};
  reg     [      3:0] lp_next_tag_q;
  reg     [      3:0] lp_tag_pipe_q                          [1:DEPTH-1];
  wire    [      3:0] lp_tag16                               [0:DEPTH-1];
  integer             stage_index;
  genvar tag_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_valid_pipe_q <= {(DEPTH - 1) {1'b0}};
      lp_next_tag_q   <= 4'd0;
    end else begin
      lp_valid_pipe_q <= lp_valid[DEPTH-2:0];
      if (dp_issue) begin
        lp_next_tag_q <= lp_next_tag_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    lp_tag_pipe_q[1] <= lp_next_tag_q;
    for (stage_index = 2; stage_index < DEPTH; stage_index = stage_index + 1) begin
      lp_tag_pipe_q[stage_index] <= lp_tag_pipe_q[stage_index-1];
    end
  end

  // The submodules take the tags of all cycles flat, and arrays read more than
  // 64 cycles after their write take the whole four-bit tag, the others its low
  // three bits
  wire [DEPTH*4-1:0] lp_tag_flat;
  assign lp_tag16[0] = lp_next_tag_q;
  generate
    for (tag_index = 1; tag_index < DEPTH; tag_index = tag_index + 1) begin : g_tag
      assign lp_tag16[tag_index] = lp_tag_pipe_q[tag_index];
    end
    for (tag_index = 0; tag_index < DEPTH; tag_index = tag_index + 1) begin : g_flat
      assign lp_tag_flat[tag_index*4+:4] = lp_tag16[tag_index];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Cycles 0 to 2: channel, loop state and dump
  reg [5:0] lp_ch_s1[0:15];
  reg lp_vflag_s1[0:7];
  // The sync job fields of the state word are read by the sync engine only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [767:0] lp_state_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DR_WIDTH-1:0] lp_dump_s3;

  always @(posedge clk) begin
    if (dp_issue) begin
      lp_ch_s1[lp_next_tag_q] <= dp_issue_ch;
      lp_vflag_s1[lp_next_tag_q[2:0]] <= dp_issue_vflag;
    end
    if (lp_valid[1]) begin
      lp_state_s2 <= dp_state_rdata;
    end
    if (lp_valid[2]) begin
      lp_dump_s3 <= dp_dump_data;
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 3: dump fields and pull-in defaults
  wire dp_pilot_s3 = lp_dump_s3[DR_PILOT_DONE];
  wire dp_data_done_s3 = lp_dump_s3[DR_DATA_DONE];
  wire dp_data_full_s3 = lp_dump_s3[DR_DATA_FULL];
  wire dp_first_s3 = lp_dump_s3[DR_FIRST];
  wire dp_warm_s3 = lp_dump_s3[DR_WARM];
  wire [1:0] dp_warm_ladder_s3 = lp_dump_s3[DR_WARM_LADDER_LSB+:2];
  wire [47:0] dp_carr_rate_s3 = lp_dump_s3[DR_CARR_RATE_LSB+:48];
  wire [31:0] dp_code_rate_s3 = lp_dump_s3[DR_CODE_RATE_LSB+:32];
  wire [6:0] dp_poff_s3 = lp_dump_s3[DR_PILOT_OFF_LSB+:7];
  wire [6:0] dp_doff_s3 = lp_dump_s3[DR_DATA_OFF_LSB+:7];
  wire [6:0] dp_ppos_s3 = lp_dump_s3[DR_PILOT_POS_LSB+:7];
  wire [6:0] dp_dpos_s3 = lp_dump_s3[DR_DATA_POS_LSB+:7];
  wire [4:0] dp_plen_s3 = lp_dump_s3[DR_PILOT_LEN_LSB+:5];
  wire dp_wipe_s3 = lp_dump_s3[DR_WIPE];
  wire dp_long_s3 = lp_dump_s3[DR_LONG];
  wire dp_pol_s3 = lp_dump_s3[DR_POLARITY];
  wire [2:0] dp_profile_s3 = lp_dump_s3[DR_PROFILE_LSB+:3];
  wire [7:0] dp_gen_s3 = lp_dump_s3[DR_GEN_LSB+:8];
  wire dp_bit_sync_s3 = lp_dump_s3[DR_CFG_LSB+CFG_BIT_SYNC];
  wire [7:0] dp_sec_plen_field_s3 = lp_dump_s3[DR_SEC_LSB+SEC_PILOT_LEN_LSB+:8];
  wire [7:0] dp_sec_dlen_field_s3 = lp_dump_s3[DR_SEC_LSB+SEC_DATA_LEN_LSB+:8];
  wire [5:0] dp_entry_s3 = lp_dump_s3[DR_SEC_LSB+SEC_PILOT_IDX_LSB+:6];
  wire [7:0] dp_sec_plen_s3 = (dp_sec_plen_field_s3 == 8'd0 || dp_sec_plen_field_s3 > 8'd128) ?
      8'd128 : dp_sec_plen_field_s3;
  wire [7:0] dp_sec_dlen_s3 = (dp_sec_dlen_field_s3 == 8'd0 || dp_sec_dlen_field_s3 > 8'd128) ?
      8'd128 : dp_sec_dlen_field_s3;
  wire dp_psync_s3 = !(dp_bit_sync_s3 && dp_sec_plen_s3 == 8'd1);
  wire [4:0] dp_len_long_s3 = (dp_plen_s3 == 5'd0) ? 5'd1 : (dp_plen_s3 > 5'd20) ? 5'd20 : dp_plen_s3;

  wire [31:0] dp_data_prompt_i_s3 = lp_dump_s3[DR_ACC_LSB+ACC_DATA_PROMPT*64+:32];
  wire [31:0] dp_data_prompt_q_s3 = lp_dump_s3[DR_ACC_LSB+ACC_DATA_PROMPT*64+32+:32];

  wire [3:0] lp_tag_s3 = lp_tag16[3];
  wire [3:0] lp_tag_s43 = lp_tag16[43];
  wire [3:0] lp_tag_s99 = lp_tag16[99];
  wire dp_state_valid_s3 = lp_vflag_s1[lp_tag_s3[2:0]];
  wire dp_default_s3 = dp_pilot_s3 && (dp_first_s3 || !dp_state_valid_s3);

  // Loop state after defaults, see the debug window table for the layout
  wire [47:0] dp_seed_s3 = dp_default_s3 ? dp_carr_rate_s3 : lp_state_s2[192+:48];
  wire [15:0] dp_pi_s3 = lp_state_s2[384+:16];
  wire [15:0] dp_pq_s3 = lp_state_s2[400+:16];
  wire dp_prev_s3 = dp_default_s3 ? 1'b0 : lp_state_s2[418];
  wire [1:0] dp_ladder_s3 = dp_default_s3 ? (dp_warm_s3 ? dp_warm_ladder_s3 : LADDER_PULL_IN) :
      (dp_state_valid_s3 ? lp_state_s2[416+:2] : LADDER_PULL_IN);
  wire dp_spol_s3 = dp_default_s3 ? (dp_warm_s3 && dp_pol_s3) : lp_state_s2[419];
  wire [6:0] dp_spoff_s3 = dp_default_s3 ? dp_poff_s3 : lp_state_s2[420+:7];
  wire [6:0] dp_sdoff_s3 = dp_default_s3 ? dp_doff_s3 : lp_state_s2[427+:7];
  wire [7:0] dp_count_s3 = dp_default_s3 ? 8'd0 : lp_state_s2[434+:8];
  wire [7:0] dp_fill_s3 = dp_default_s3 ? 8'd0 : lp_state_s2[448+:8];
  wire dp_ddu_s3 = dp_default_s3 ? 1'b0 : lp_state_s2[LOOP_STATE_DDU];
  wire [7:0] dp_dn_s3 = dp_default_s3 ? 8'd0 : lp_state_s2[LOOP_STATE_DN_LSB+:DD_COUNT_W];
  wire [127:0] dp_hp_s3 = dp_default_s3 ? 128'd0 : lp_state_s2[512+:128];
  wire [127:0] dp_hd_s3 = dp_default_s3 ? 128'd0 : lp_state_s2[640+:128];

  // Dump fields for later cycles
  wire dp_four_s3 = dp_wipe_s3 && dp_psync_s3;
  wire dp_sign_p_s3 = lp_dump_s3[DR_ACC_LSB+ACC_PILOT_PROMPT*64+31];
  wire dp_sign_d_s3 = lp_dump_s3[DR_ACC_LSB+ACC_DATA_PROMPT*64+31];
  wire [127:0] dp_sym_s3 = {
    dp_data_prompt_q_s3,
    dp_data_prompt_i_s3,
    REC_TYPE_SYMBOL,
    dp_pol_s3,
    lp_dump_s3[DR_SAT_LSB+ACC_DATA_PROMPT],
    lp_ch_s1[lp_tag_s3],
    lp_dump_s3[DR_SAMPLE_LSB+:48]
  };

  assign dp_prof_sel = dp_profile_s3;

  // Filter and lock state after defaults
  wire [63:0] dp_f1_s3 = dp_default_s3 ? 64'd0 : lp_state_s2[0+:64];
  wire [63:0] dp_f2_s3 = dp_default_s3 ? {{16{dp_carr_rate_s3[47]}}, dp_carr_rate_s3} << 16 :
      lp_state_s2[64+:64];
  wire [63:0] dp_c_s3 = dp_default_s3 ? {16'd0, dp_code_rate_s3, 16'd0} : lp_state_s2[128+:64];
  wire [31:0] dp_ld_s3 = dp_default_s3 ? 32'd0 : lp_state_s2[256+:32];
  wire [31:0] dp_lp_s3 = dp_default_s3 ? 32'd0 : lp_state_s2[288+:32];
  wire [31:0] dp_ca_s3 = dp_default_s3 ? 32'd0 : lp_state_s2[320+:32];
  wire [31:0] dp_cw_s3 = dp_default_s3 ? 32'd0 : lp_state_s2[352+:32];

  // ---------------------------------------------------------------------
  // Discriminators, cycles 3 to 82
  wire [15:0] disc_i16_s5;
  wire [15:0] disc_q16_s5;
  wire [15:0] disc_i16_s6;
  wire [15:0] disc_q16_s6;
  wire [15:0] disc_ep16_s36;
  wire [15:0] disc_ef16_s42;
  wire [15:0] disc_ec16_s82;
  wire disc_dd_sel_s47;
  wire disc_fll_ind_s43;
  wire [15:0] disc_lock_counts_s42;
  wire ladder_fll_run_s42;

  jnd_loop_disc u_disc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .disc_valid          (lp_valid),
      .disc_tag_flat       (lp_tag_flat),
      .dp_acc_s3           (lp_dump_s3[DR_ACC_LSB+:DR_ACC_W]),
      .dp_pi_s3            (dp_pi_s3),
      .dp_pq_s3            (dp_pq_s3),
      .dp_four_s3          (dp_four_s3),
      .dp_prof_s3          (dp_prof_words[447:256]),
      .dp_ladder_s3        (dp_ladder_s3),
      .dp_dn_s3            (dp_dn_s3),
      .ladder_fll_run_s42  (ladder_fll_run_s42),
      .disc_i16_s5         (disc_i16_s5),
      .disc_q16_s5         (disc_q16_s5),
      .disc_i16_s6         (disc_i16_s6),
      .disc_q16_s6         (disc_q16_s6),
      .disc_ep16_s36       (disc_ep16_s36),
      .disc_ef16_s42       (disc_ef16_s42),
      .disc_ec16_s82       (disc_ec16_s82),
      .disc_dd_sel_s47     (disc_dd_sel_s47),
      .disc_fll_ind_s43    (disc_fll_ind_s43),
      .disc_lock_counts_s42(disc_lock_counts_s42)
  );

  // ---------------------------------------------------------------------
  // Lock statistics and loop filters
  wire lock_pll_ind;
  wire [7:0] lock_cn0;
  wire [31:0] lock_ld_next;
  wire [31:0] lock_lp_next;
  wire [31:0] lock_ca_next;
  wire [31:0] lock_cw_next;

  jnd_loop_lock u_lock (
      .clk          (clk),
      .lock_valid   (lp_valid),
      .lock_tag_flat(lp_tag_flat),
      .lock_ld      (dp_ld_s3),
      .lock_lp      (dp_lp_s3),
      .lock_ca      (dp_ca_s3),
      .lock_cw      (dp_cw_s3),
      .lock_pll_word(dp_prof_words[9*32+:32]),
      .lock_cn0_word(dp_prof_words[13*32+:32]),
      .lock_len     (dp_long_s3 ? dp_len_long_s3 : 5'd1),
      .lock_i16     (disc_i16_s5),
      .lock_q16     (disc_q16_s5),
      .lock_pll_ind (lock_pll_ind),
      .lock_cn0     (lock_cn0),
      .lock_ld_next (lock_ld_next),
      .lock_lp_next (lock_lp_next),
      .lock_ca_next (lock_ca_next),
      .lock_cw_next (lock_cw_next)
  );

  wire [47:0] flt_carr_out;
  wire [31:0] flt_code_out;
  wire [63:0] flt_f1_next;
  wire [63:0] flt_f2_next;
  wire [63:0] flt_c_next;

  jnd_loop_filter u_filter (
      .clk         (clk),
      .flt_valid   (lp_valid),
      .flt_tag_flat(lp_tag_flat),
      .flt_f1      (dp_f1_s3),
      .flt_f2      (dp_f2_s3),
      .flt_c       (dp_c_s3),
      .flt_seed    (dp_seed_s3),
      .flt_gains   (dp_prof_words[255:0]),
      .flt_dd_gains(dp_prof_words[PROF_DD_K1*32+:64]),
      .flt_dd_sel  (disc_dd_sel_s47),
      .flt_ep16    (disc_ep16_s36),
      .flt_ef16    (disc_ef16_s42),
      .flt_ec      (disc_ec16_s82),
      .flt_carr_out(flt_carr_out),
      .flt_code_out(flt_code_out),
      .flt_f1_next (flt_f1_next),
      .flt_f2_next (flt_f2_next),
      .flt_c_next  (flt_c_next)
  );

  // ---------------------------------------------------------------------
  // Tracking ladder, histories and sync, cycles 43 and 47
  wire [  1:0] ladder_state_s99;
  wire [  7:0] ladder_count_s99;
  wire [  7:0] ladder_fill_s99;
  wire [127:0] ladder_hp_s99;
  wire [127:0] ladder_hd_s99;
  wire         ladder_prev_s99;
  wire         ladder_spol_s99;
  wire [  6:0] ladder_spoff_s99;
  wire [  6:0] ladder_sdoff_s99;
  wire         ladder_loss_s99;
  wire         ladder_launch_s99;
  wire [ 15:0] ladder_status_s99;
  wire [ 15:0] ladder_stage_s99;
  wire         ladder_pilot_s99;
  wire [  6:0] ladder_poff_s99;
  wire [  6:0] ladder_doff_s99;
  wire [  7:0] ladder_gen_s99;
  wire         ladder_ddu_s99;
  wire [  7:0] ladder_dn_s99;
  wire         ladder_fallback_s99;

  assign dp_sync_ch = lp_ch_s1[lp_tag_s43];

  jnd_loop_ladder u_ladder (
      .clk                 (clk),
      .ladder_valid        (lp_valid),
      .ladder_tag_flat     (lp_tag_flat),
      .dp_prev_s3          (dp_prev_s3),
      .dp_ladder_s3        (dp_ladder_s3),
      .dp_spol_s3          (dp_spol_s3),
      .dp_spoff_s3         (dp_spoff_s3),
      .dp_sdoff_s3         (dp_sdoff_s3),
      .dp_count_s3         (dp_count_s3),
      .dp_fill_s3          (dp_fill_s3),
      .dp_hp_s3            (dp_hp_s3),
      .dp_hd_s3            (dp_hd_s3),
      .dp_pilot_s3         (dp_pilot_s3),
      .dp_wipe_s3          (dp_wipe_s3),
      .dp_long_s3          (dp_long_s3),
      .dp_pol_s3           (dp_pol_s3),
      .dp_poff_s3          (dp_poff_s3),
      .dp_doff_s3          (dp_doff_s3),
      .dp_gen_s3           (dp_gen_s3),
      .dp_sign_p_s3        (dp_sign_p_s3),
      .dp_sign_d_s3        (dp_sign_d_s3),
      .dp_ddu_s3           (dp_ddu_s3),
      .dp_dn_s3            (dp_dn_s3),
      .lock_pll_ind        (lock_pll_ind),
      .lock_cn0            (lock_cn0),
      .disc_fll_ind_s43    (disc_fll_ind_s43),
      .disc_lock_counts_s42(disc_lock_counts_s42),
      .sync_look_done      (sync_look_done),
      .sync_look_found     (sync_look_found),
      .sync_look_poff      (sync_look_poff),
      .sync_look_doff      (sync_look_doff),
      .sync_look_pol       (sync_look_pol),
      .sync_look_gen       (sync_look_gen),
      .sync_look_busy      (sync_look_busy),
      .disc_dd_sel_s47     (disc_dd_sel_s47),
      .ladder_fll_run_s42  (ladder_fll_run_s42),
      .ladder_state_s99    (ladder_state_s99),
      .ladder_count_s99    (ladder_count_s99),
      .ladder_fill_s99     (ladder_fill_s99),
      .ladder_hp_s99       (ladder_hp_s99),
      .ladder_hd_s99       (ladder_hd_s99),
      .ladder_prev_s99     (ladder_prev_s99),
      .ladder_spol_s99     (ladder_spol_s99),
      .ladder_spoff_s99    (ladder_spoff_s99),
      .ladder_sdoff_s99    (ladder_sdoff_s99),
      .ladder_loss_s99     (ladder_loss_s99),
      .ladder_launch_s99   (ladder_launch_s99),
      .ladder_status_s99   (ladder_status_s99),
      .ladder_stage_s99    (ladder_stage_s99),
      .ladder_pilot_s99    (ladder_pilot_s99),
      .ladder_poff_s99     (ladder_poff_s99),
      .ladder_doff_s99     (ladder_doff_s99),
      .ladder_gen_s99      (ladder_gen_s99),
      .ladder_ddu_s99      (ladder_ddu_s99),
      .ladder_dn_s99       (ladder_dn_s99),
      .ladder_fallback_s99 (ladder_fallback_s99)
  );

  // ---------------------------------------------------------------------
  // Update, symbol, state write and events, cycle 99
  jnd_loop_wb #(
      .UP_WIDTH(UP_WIDTH)
  ) u_wb (
      .clk                (clk),
      .rst_n              (rst_n),
      .wb_valid           (lp_valid),
      .wb_tag_flat        (lp_tag_flat),
      .dp_ch_s99          (lp_ch_s1[lp_tag_s99]),
      .dp_seed_s3         (dp_seed_s3),
      .dp_data_done_s3    (dp_data_done_s3),
      .dp_data_full_s3    (dp_data_full_s3),
      .dp_ppos_s3         (dp_ppos_s3),
      .dp_dpos_s3         (dp_dpos_s3),
      .dp_profile_s3      (dp_profile_s3),
      .dp_bit_sync_s3     (dp_bit_sync_s3),
      .dp_sec_plen_s3     (dp_sec_plen_s3),
      .dp_sec_dlen_s3     (dp_sec_dlen_s3),
      .dp_entry_s3        (dp_entry_s3),
      .dp_sym_s3          (dp_sym_s3),
      .disc_i16_s6        (disc_i16_s6),
      .disc_q16_s6        (disc_q16_s6),
      .ladder_state_s99   (ladder_state_s99),
      .ladder_count_s99   (ladder_count_s99),
      .ladder_fill_s99    (ladder_fill_s99),
      .ladder_hp_s99      (ladder_hp_s99),
      .ladder_hd_s99      (ladder_hd_s99),
      .ladder_prev_s99    (ladder_prev_s99),
      .ladder_spol_s99    (ladder_spol_s99),
      .ladder_spoff_s99   (ladder_spoff_s99),
      .ladder_sdoff_s99   (ladder_sdoff_s99),
      .ladder_loss_s99    (ladder_loss_s99),
      .ladder_launch_s99  (ladder_launch_s99),
      .ladder_status_s99  (ladder_status_s99),
      .ladder_stage_s99   (ladder_stage_s99),
      .ladder_pilot_s99   (ladder_pilot_s99),
      .ladder_poff_s99    (ladder_poff_s99),
      .ladder_doff_s99    (ladder_doff_s99),
      .ladder_gen_s99     (ladder_gen_s99),
      .ladder_ddu_s99     (ladder_ddu_s99),
      .ladder_dn_s99      (ladder_dn_s99),
      .ladder_fallback_s99(ladder_fallback_s99),
      .flt_carr_out       (flt_carr_out),
      .flt_code_out       (flt_code_out),
      .flt_f1_next        (flt_f1_next),
      .flt_f2_next        (flt_f2_next),
      .flt_c_next         (flt_c_next),
      .lock_ld_next       (lock_ld_next),
      .lock_lp_next       (lock_lp_next),
      .lock_ca_next       (lock_ca_next),
      .lock_cw_next       (lock_cw_next),
      .upd_valid          (upd_valid),
      .upd_data           (upd_data),
      .sym_valid          (sym_valid),
      .sym_data           (sym_data),
      .dp_wr_valid        (dp_wr_valid),
      .dp_wr_ch           (dp_wr_ch),
      .dp_wr_data         (dp_wr_data),
      .loop_lock_loss     (loop_lock_loss),
      .loop_lock_loss_ch  (loop_lock_loss_ch),
      .loop_dd_fallback   (loop_dd_fallback),
      .loop_dd_fallback_ch(loop_dd_fallback_ch),
      .dp_sync_launch     (dp_sync_launch),
      .dp_sync_clear      (dp_sync_clear),
      .dp_sync_launch_ch  (dp_sync_launch_ch)
  );

endmodule
