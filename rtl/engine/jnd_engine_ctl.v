// Engine control: the host side with shadows and commands, the loop update
// intake, and the per-slot channel states, held updates and staged contexts
// that the slot pipeline reads.
module jnd_engine_ctl (
    clk,
    rst_n,
    eng_phase,
    eng_latch,
    tb_sample_lo,
    eng_proc_sample,
    eng_latch_sample,
    ctx_wr_valid,
    ctx_wr_ch,
    ctx_wr_word,
    ctx_wr_data,
    eng_ctx_wr_done,
    eng_ctx_wr_refused,
    ctx_rd_valid,
    ctx_rd_ch,
    ctx_rd_word,
    eng_ctx_rd_done,
    eng_ctx_rd_data,
    cmd_valid,
    cmd_ch,
    cmd_op,
    eng_cmd_done,
    eng_cmd_refused,
    upd_valid,
    upd_data,
    eng_late,
    eng_stale,
    cg_load_valid,
    cg_load_slot,
    cg_load_cfg,
    cg_load_code_len,
    cg_load_pilot_a_taps,
    cg_load_pilot_b_taps,
    cg_load_pilot_a_init,
    cg_load_pilot_b_init,
    cg_load_pilot_gen,
    cg_load_data_a_taps,
    cg_load_data_b_taps,
    cg_load_data_a_init,
    cg_load_data_b_init,
    cg_load_data_gen,
    cg_load_sec,
    cg_load_a_short,
    eng_status_flat,
    eng_last_dump_flat,
    eng_post_hot,
    eng_post_sample_lo,
    eng_slot_s0,
    eng_state_s0,
    eng_gen_s0,
    eng_commit_pending_s0,
    eng_restart_pending_s0,
    eng_stage_pending_s0,
    eng_held_valid_s0,
    eng_held_ready_s0,
    eng_held_carr_rate_s0,
    eng_held_code_rate_s0,
    eng_held_status_s0,
    eng_held_stage_valid_s0,
    eng_held_pilot_off_s0,
    eng_held_data_off_s0,
    eng_held_pilot_red_s0,
    eng_held_data_red_s0,
    eng_held_polarity_s0,
    eng_held_wipe_s0,
    eng_held_long_s0,
    eng_staged_cfg_s0,
    eng_staged_taps_s0,
    eng_staged_carr_rate_s0,
    eng_staged_code_rate_s0,
    eng_staged_frac_s0,
    eng_staged_phase_s0,
    eng_start_due_s0,
    eng_staged_warm_s0,
    eng_staged_pilot_red_s0,
    eng_staged_data_red_s0,
    eng_staged_sec_s0,
    eng_slot_s6,
    eng_state_s6,
    eng_stop_pending_s6,
    eng_stop_sample_lo_s6,
    eng_held_valid_s6,
    eng_held_due_lo_s6,
    eng_held_carr_rate_s6,
    eng_held_code_rate_s6,
    eng_held_status_s6,
    eng_valid_s0,
    eng_activate_s0,
    eng_restart_apply_s0,
    eng_commit_apply_s0,
    eng_held_apply_s0,
    eng_stage_defer_s0,
    eng_stage_apply_s0
);

  parameter integer ENGINE = 0;
  parameter integer NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_PHASE_W-1:0] eng_phase;
  input wire eng_latch;
  input wire [DUE_W-1:0] tb_sample_lo;
  input wire [SAMPLE_COUNT_W-1:0] eng_proc_sample;
  input wire [SAMPLE_COUNT_W-1:0] eng_latch_sample;

  input wire ctx_wr_valid;
  input wire [CHANNEL_W-1:0] ctx_wr_ch;
  input wire [CTX_WORD_W-1:0] ctx_wr_word;
  input wire [31:0] ctx_wr_data;
  output reg eng_ctx_wr_done;
  output reg eng_ctx_wr_refused;
  input wire ctx_rd_valid;
  input wire [CHANNEL_W-1:0] ctx_rd_ch;
  input wire [CTX_WORD_W-1:0] ctx_rd_word;
  output reg eng_ctx_rd_done;
  output wire [31:0] eng_ctx_rd_data;
  input wire cmd_valid;
  input wire [CHANNEL_W-1:0] cmd_ch;
  input wire [CMD_W-1:0] cmd_op;
  output reg eng_cmd_done;
  output reg eng_cmd_refused;

  input wire upd_valid;
  input wire [UP_W-1:0] upd_data;
  output reg eng_late;
  output reg eng_stale;

  output reg cg_load_valid;
  output reg [SLOT_W-1:0] cg_load_slot;
  output wire [31:0] cg_load_cfg;
  output wire [CHIP_W-1:0] cg_load_code_len;
  output wire [LFSR_W-1:0] cg_load_pilot_a_taps;
  output wire [LFSR_W-1:0] cg_load_pilot_b_taps;
  output wire [LFSR_W-1:0] cg_load_pilot_a_init;
  output wire [LFSR_W-1:0] cg_load_pilot_b_init;
  output wire [31:0] cg_load_pilot_gen;
  output wire [LFSR_W-1:0] cg_load_data_a_taps;
  output wire [LFSR_W-1:0] cg_load_data_b_taps;
  output wire [LFSR_W-1:0] cg_load_data_a_init;
  output wire [LFSR_W-1:0] cg_load_data_b_init;
  output wire [31:0] cg_load_data_gen;
  output wire [31:0] cg_load_sec;
  output wire [31:0] cg_load_a_short;

  input wire [SLOTS_PER_ENGINE*STATUS_W-1:0] eng_status_flat;
  input wire [SLOTS_PER_ENGINE*9-1:0] eng_last_dump_flat;
  input wire [SLOTS_PER_ENGINE-1:0] eng_post_hot;
  input wire [DUE_W-1:0] eng_post_sample_lo;

  input wire [SLOT_W-1:0] eng_slot_s0;
  output wire [CH_STATE_W-1:0] eng_state_s0;
  output wire [GEN_W-1:0] eng_gen_s0;
  output wire eng_commit_pending_s0;
  output wire eng_restart_pending_s0;
  output wire eng_stage_pending_s0;
  output wire eng_held_valid_s0;
  output wire eng_held_ready_s0;
  output wire [CARR_RATE_W-1:0] eng_held_carr_rate_s0;
  output wire [CODE_RATE_W-1:0] eng_held_code_rate_s0;
  output wire [STATUS_W-1:0] eng_held_status_s0;
  output wire eng_held_stage_valid_s0;
  output wire [SEC_POS_W-1:0] eng_held_pilot_off_s0;
  output wire [SEC_POS_W-1:0] eng_held_data_off_s0;
  output wire [SEC_POS_W-1:0] eng_held_pilot_red_s0;
  output wire [SEC_POS_W-1:0] eng_held_data_red_s0;
  output wire eng_held_polarity_s0;
  output wire eng_held_wipe_s0;
  output wire eng_held_long_s0;
  output wire [31:0] eng_staged_cfg_s0;
  output wire [TAPS_W-1:0] eng_staged_taps_s0;
  output wire [CARR_RATE_W-1:0] eng_staged_carr_rate_s0;
  output wire [CODE_RATE_W-1:0] eng_staged_code_rate_s0;
  output wire [CODE_FRAC_W-1:0] eng_staged_frac_s0;
  output wire [CARR_START_W-1:0] eng_staged_phase_s0;
  output wire eng_start_due_s0;
  output wire [WARM_W-1:0] eng_staged_warm_s0;
  output wire [SEC_POS_W-1:0] eng_staged_pilot_red_s0;
  output wire [SEC_POS_W-1:0] eng_staged_data_red_s0;
  output wire [31:0] eng_staged_sec_s0;

  input wire [SLOT_W-1:0] eng_slot_s6;
  output wire [CH_STATE_W-1:0] eng_state_s6;
  output wire eng_stop_pending_s6;
  output wire [DUE_W-1:0] eng_stop_sample_lo_s6;
  output wire eng_held_valid_s6;
  output wire [DUE_W-1:0] eng_held_due_lo_s6;
  output wire [CARR_RATE_W-1:0] eng_held_carr_rate_s6;
  output wire [CODE_RATE_W-1:0] eng_held_code_rate_s6;
  output wire [STATUS_W-1:0] eng_held_status_s6;

  input wire eng_valid_s0;
  input wire eng_activate_s0;
  input wire eng_restart_apply_s0;
  input wire eng_commit_apply_s0;
  input wire eng_held_apply_s0;
  input wire eng_stage_defer_s0;
  input wire eng_stage_apply_s0;

  // Per-slot registers seen by the host and the intake
  wire [SLOTS_PER_ENGINE*CH_STATE_W-1:0] eng_state_flat;
  wire [SLOTS_PER_ENGINE*GEN_W-1:0] eng_gen_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_commit_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_restart_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_held_valid_flat;
  wire [SLOTS_PER_ENGINE*SAMPLE_COUNT_W-1:0] eng_staged_sample_flat;
  wire [SLOTS_PER_ENGINE*32-1:0] eng_staged_sec_flat;
  wire [SLOTS_PER_ENGINE*DUE_W-1:0] eng_dump_lo_flat;

  // Decided command and its staged context
  wire eng_hold_valid;
  wire eng_hold_apply;
  wire [SLOT_W-1:0] eng_hold_slot;
  wire [CMD_W-1:0] eng_hold_op;
  wire [SEC_POS_W-1:0] eng_hold_pilot_red;
  wire [SEC_POS_W-1:0] eng_hold_data_red;
  wire [DUE_W-1:0] eng_hold_sample_lo;
  wire [31:0] eng_shadow_cfg;
  wire [TAPS_W-1:0] eng_shadow_taps;
  wire [CARR_RATE_W-1:0] eng_shadow_carr_rate;
  wire [CODE_RATE_W-1:0] eng_shadow_code_rate;
  wire [CODE_FRAC_W-1:0] eng_shadow_frac;
  wire [CARR_START_W-1:0] eng_shadow_phase;
  wire [SAMPLE_COUNT_W-1:0] eng_shadow_sample;
  wire [WARM_W-1:0] eng_shadow_warm;
  wire [31:0] eng_shadow_sec;

  // Completed update intake
  wire eng_intake_write;
  wire [SLOT_W-1:0] eng_intake_slot_s2;
  wire [UP_W-1:0] eng_intake_data_s2;
  wire [DUE_W-1:0] eng_intake_due_s2;
  wire [SEC_POS_W-1:0] eng_intake_pilot_step_s2;
  wire [SEC_POS_W-1:0] eng_intake_data_step_s2;

  jnd_engine_cmd #(
      .ENGINE    (ENGINE),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_cmd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_phase             (eng_phase),
      .eng_latch             (eng_latch),
      .eng_proc_sample       (eng_proc_sample),
      .ctx_wr_valid          (ctx_wr_valid),
      .ctx_wr_ch             (ctx_wr_ch),
      .ctx_wr_word           (ctx_wr_word),
      .ctx_wr_data           (ctx_wr_data),
      .eng_ctx_wr_done       (eng_ctx_wr_done),
      .eng_ctx_wr_refused    (eng_ctx_wr_refused),
      .ctx_rd_valid          (ctx_rd_valid),
      .ctx_rd_ch             (ctx_rd_ch),
      .ctx_rd_word           (ctx_rd_word),
      .eng_ctx_rd_done       (eng_ctx_rd_done),
      .eng_ctx_rd_data       (eng_ctx_rd_data),
      .cmd_valid             (cmd_valid),
      .cmd_ch                (cmd_ch),
      .cmd_op                (cmd_op),
      .eng_cmd_done          (eng_cmd_done),
      .eng_cmd_refused       (eng_cmd_refused),
      .eng_state_flat        (eng_state_flat),
      .eng_gen_flat          (eng_gen_flat),
      .eng_commit_flat       (eng_commit_flat),
      .eng_restart_flat      (eng_restart_flat),
      .eng_staged_sample_flat(eng_staged_sample_flat),
      .eng_staged_sec_flat   (eng_staged_sec_flat),
      .eng_status_flat       (eng_status_flat),
      .eng_last_dump_flat    (eng_last_dump_flat),
      .eng_hold_valid        (eng_hold_valid),
      .eng_hold_apply        (eng_hold_apply),
      .eng_hold_slot         (eng_hold_slot),
      .eng_hold_op           (eng_hold_op),
      .eng_hold_pilot_red    (eng_hold_pilot_red),
      .eng_hold_data_red     (eng_hold_data_red),
      .eng_hold_sample_lo    (eng_hold_sample_lo),
      .eng_shadow_cfg        (eng_shadow_cfg),
      .eng_shadow_taps       (eng_shadow_taps),
      .eng_shadow_carr_rate  (eng_shadow_carr_rate),
      .eng_shadow_code_rate  (eng_shadow_code_rate),
      .eng_shadow_frac       (eng_shadow_frac),
      .eng_shadow_phase      (eng_shadow_phase),
      .eng_shadow_sample     (eng_shadow_sample),
      .eng_shadow_warm       (eng_shadow_warm),
      .eng_shadow_sec        (eng_shadow_sec),
      .cg_load_valid         (cg_load_valid),
      .cg_load_slot          (cg_load_slot),
      .cg_load_cfg           (cg_load_cfg),
      .cg_load_code_len      (cg_load_code_len),
      .cg_load_pilot_a_taps  (cg_load_pilot_a_taps),
      .cg_load_pilot_b_taps  (cg_load_pilot_b_taps),
      .cg_load_pilot_a_init  (cg_load_pilot_a_init),
      .cg_load_pilot_b_init  (cg_load_pilot_b_init),
      .cg_load_pilot_gen     (cg_load_pilot_gen),
      .cg_load_data_a_taps   (cg_load_data_a_taps),
      .cg_load_data_b_taps   (cg_load_data_b_taps),
      .cg_load_data_a_init   (cg_load_data_a_init),
      .cg_load_data_b_init   (cg_load_data_b_init),
      .cg_load_data_gen      (cg_load_data_gen),
      .cg_load_sec           (cg_load_sec),
      .cg_load_a_short       (cg_load_a_short)
  );

  jnd_engine_intake #(
      .ENGINE(ENGINE)
  ) u_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .upd_valid               (upd_valid),
      .upd_data                (upd_data),
      .tb_sample_lo            (tb_sample_lo),
      .eng_state_flat          (eng_state_flat),
      .eng_gen_flat            (eng_gen_flat),
      .eng_held_valid_flat     (eng_held_valid_flat),
      .eng_staged_sec_flat     (eng_staged_sec_flat),
      .eng_dump_lo_flat        (eng_dump_lo_flat),
      .eng_valid_s0            (eng_valid_s0),
      .eng_slot_s0             (eng_slot_s0),
      .eng_restart_apply_s0    (eng_restart_apply_s0),
      .eng_hold_apply          (eng_hold_apply),
      .eng_hold_slot           (eng_hold_slot),
      .eng_hold_op             (eng_hold_op),
      .eng_intake_write        (eng_intake_write),
      .eng_intake_slot_s2      (eng_intake_slot_s2),
      .eng_intake_data_s2      (eng_intake_data_s2),
      .eng_intake_due_s2       (eng_intake_due_s2),
      .eng_intake_pilot_step_s2(eng_intake_pilot_step_s2),
      .eng_intake_data_step_s2 (eng_intake_data_step_s2),
      .eng_late                (eng_late),
      .eng_stale               (eng_stale)
  );

  jnd_engine_slots u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .eng_latch               (eng_latch),
      .eng_latch_sample        (eng_latch_sample),
      .eng_proc_sample_lo      (eng_proc_sample[DUE_W-1:0]),
      .eng_valid_s0            (eng_valid_s0),
      .eng_slot_s0             (eng_slot_s0),
      .eng_activate_s0         (eng_activate_s0),
      .eng_restart_apply_s0    (eng_restart_apply_s0),
      .eng_commit_apply_s0     (eng_commit_apply_s0),
      .eng_held_apply_s0       (eng_held_apply_s0),
      .eng_stage_defer_s0      (eng_stage_defer_s0),
      .eng_stage_apply_s0      (eng_stage_apply_s0),
      .eng_hold_valid          (eng_hold_valid),
      .eng_hold_apply          (eng_hold_apply),
      .eng_hold_slot           (eng_hold_slot),
      .eng_hold_op             (eng_hold_op),
      .eng_hold_pilot_red      (eng_hold_pilot_red),
      .eng_hold_data_red       (eng_hold_data_red),
      .eng_hold_sample_lo      (eng_hold_sample_lo),
      .eng_shadow_cfg          (eng_shadow_cfg),
      .eng_shadow_taps         (eng_shadow_taps),
      .eng_shadow_carr_rate    (eng_shadow_carr_rate),
      .eng_shadow_code_rate    (eng_shadow_code_rate),
      .eng_shadow_frac         (eng_shadow_frac),
      .eng_shadow_phase        (eng_shadow_phase),
      .eng_shadow_sample       (eng_shadow_sample),
      .eng_shadow_warm         (eng_shadow_warm),
      .eng_shadow_sec          (eng_shadow_sec),
      .eng_intake_write        (eng_intake_write),
      .eng_intake_slot_s2      (eng_intake_slot_s2),
      .eng_intake_data_s2      (eng_intake_data_s2),
      .eng_intake_due_s2       (eng_intake_due_s2),
      .eng_intake_pilot_step_s2(eng_intake_pilot_step_s2),
      .eng_intake_data_step_s2 (eng_intake_data_step_s2),
      .eng_post_hot            (eng_post_hot),
      .eng_post_sample_lo      (eng_post_sample_lo),
      .eng_state_flat          (eng_state_flat),
      .eng_gen_flat            (eng_gen_flat),
      .eng_commit_flat         (eng_commit_flat),
      .eng_restart_flat        (eng_restart_flat),
      .eng_held_valid_flat     (eng_held_valid_flat),
      .eng_staged_sample_flat  (eng_staged_sample_flat),
      .eng_staged_sec_flat     (eng_staged_sec_flat),
      .eng_dump_lo_flat        (eng_dump_lo_flat),
      .eng_state_s0            (eng_state_s0),
      .eng_gen_s0              (eng_gen_s0),
      .eng_commit_pending_s0   (eng_commit_pending_s0),
      .eng_restart_pending_s0  (eng_restart_pending_s0),
      .eng_stage_pending_s0    (eng_stage_pending_s0),
      .eng_held_valid_s0       (eng_held_valid_s0),
      .eng_held_ready_s0       (eng_held_ready_s0),
      .eng_held_carr_rate_s0   (eng_held_carr_rate_s0),
      .eng_held_code_rate_s0   (eng_held_code_rate_s0),
      .eng_held_status_s0      (eng_held_status_s0),
      .eng_held_stage_valid_s0 (eng_held_stage_valid_s0),
      .eng_held_pilot_off_s0   (eng_held_pilot_off_s0),
      .eng_held_data_off_s0    (eng_held_data_off_s0),
      .eng_held_pilot_red_s0   (eng_held_pilot_red_s0),
      .eng_held_data_red_s0    (eng_held_data_red_s0),
      .eng_held_polarity_s0    (eng_held_polarity_s0),
      .eng_held_wipe_s0        (eng_held_wipe_s0),
      .eng_held_long_s0        (eng_held_long_s0),
      .eng_staged_cfg_s0       (eng_staged_cfg_s0),
      .eng_staged_taps_s0      (eng_staged_taps_s0),
      .eng_staged_carr_rate_s0 (eng_staged_carr_rate_s0),
      .eng_staged_code_rate_s0 (eng_staged_code_rate_s0),
      .eng_staged_frac_s0      (eng_staged_frac_s0),
      .eng_staged_phase_s0     (eng_staged_phase_s0),
      .eng_start_due_s0        (eng_start_due_s0),
      .eng_staged_warm_s0      (eng_staged_warm_s0),
      .eng_staged_pilot_red_s0 (eng_staged_pilot_red_s0),
      .eng_staged_data_red_s0  (eng_staged_data_red_s0),
      .eng_staged_sec_s0       (eng_staged_sec_s0),
      .eng_slot_s6             (eng_slot_s6),
      .eng_state_s6            (eng_state_s6),
      .eng_stop_pending_s6     (eng_stop_pending_s6),
      .eng_stop_sample_lo_s6   (eng_stop_sample_lo_s6),
      .eng_held_valid_s6       (eng_held_valid_s6),
      .eng_held_due_lo_s6      (eng_held_due_lo_s6),
      .eng_held_carr_rate_s6   (eng_held_carr_rate_s6),
      .eng_held_code_rate_s6   (eng_held_code_rate_s6),
      .eng_held_status_s6      (eng_held_status_s6)
  );

endmodule
