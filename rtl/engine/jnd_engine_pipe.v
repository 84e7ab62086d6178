// Slot pipeline of a correlator engine. Each cycle one slot enters stage 0,
// where held updates, commits, restarts and starts are applied to the state at
// the start of the sample. The code generator sees the slot in stage 2 and
// answers in stage 4, the accumulators close in stage 5 and the dump record
// leaves in stage 6, so a slot's read-modify-write loop closes within the eight
// cycles of a sample.
module jnd_engine_pipe (
    clk,
    rst_n,
    eng_proc_sample_next,
    eng_proc_epoch,
    eng_proc_i,
    eng_proc_q,
    eng_proc_blank,
    eng_valid_s0,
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
    eng_activate_s0,
    eng_restart_apply_s0,
    eng_commit_apply_s0,
    eng_held_apply_s0,
    eng_stage_defer_s0,
    eng_stage_apply_s0,
    cg_op_valid,
    cg_op_slot,
    cg_op_first,
    cg_op_advance,
    cg_op_pilot_pos,
    cg_op_data_pos,
    cg_out_valid,
    cg_out_slot,
    cg_win_pilot,
    cg_win_pilot_valid,
    cg_win_data,
    cg_win_data_valid,
    cg_sec_pilot,
    cg_sec_data,
    cg_chip,
    cg_epoch,
    eng_mbox_wr_valid,
    eng_mbox_wr_slot,
    eng_mbox_wr_data,
    eng_cap_wr_valid,
    eng_cap_wr_slot,
    eng_cap_wr_data,
    eng_post_hot,
    eng_post_sample_lo,
    eng_status_flat,
    eng_last_dump_flat,
    eng_sat,
    eng_tap_valid,
    eng_tap_slot,
    eng_tap_data,
    eng_spacing
);

  parameter integer ENGINE = 0;
  parameter integer NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam integer ACCS_W = NUM_ACC * 2 * ACC_W;

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_COUNT_W-1:0] eng_proc_sample_next;
  input wire eng_proc_epoch;
  input wire [MAX_INPUTS*CS_W-1:0] eng_proc_i;
  input wire [MAX_INPUTS*CS_W-1:0] eng_proc_q;
  input wire [MAX_INPUTS-1:0] eng_proc_blank;

  input wire eng_valid_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire [CH_STATE_W-1:0] eng_state_s0;
  input wire [GEN_W-1:0] eng_gen_s0;
  input wire eng_commit_pending_s0;
  input wire eng_restart_pending_s0;
  input wire eng_stage_pending_s0;
  input wire eng_held_valid_s0;
  input wire eng_held_ready_s0;
  input wire [CARR_RATE_W-1:0] eng_held_carr_rate_s0;
  input wire [CODE_RATE_W-1:0] eng_held_code_rate_s0;
  input wire [STATUS_W-1:0] eng_held_status_s0;
  input wire eng_held_stage_valid_s0;
  input wire [SEC_POS_W-1:0] eng_held_pilot_off_s0;
  input wire [SEC_POS_W-1:0] eng_held_data_off_s0;
  input wire [SEC_POS_W-1:0] eng_held_pilot_red_s0;
  input wire [SEC_POS_W-1:0] eng_held_data_red_s0;
  input wire eng_held_polarity_s0;
  input wire eng_held_wipe_s0;
  input wire eng_held_long_s0;
  input wire [31:0] eng_staged_cfg_s0;
  input wire [TAPS_W-1:0] eng_staged_taps_s0;
  input wire [CARR_RATE_W-1:0] eng_staged_carr_rate_s0;
  input wire [CODE_RATE_W-1:0] eng_staged_code_rate_s0;
  input wire [CODE_FRAC_W-1:0] eng_staged_frac_s0;
  input wire [CARR_START_W-1:0] eng_staged_phase_s0;
  input wire eng_start_due_s0;
  input wire [WARM_W-1:0] eng_staged_warm_s0;
  input wire [SEC_POS_W-1:0] eng_staged_pilot_red_s0;
  input wire [SEC_POS_W-1:0] eng_staged_data_red_s0;
  input wire [31:0] eng_staged_sec_s0;
  output wire [SLOT_W-1:0] eng_slot_s6;
  input wire [CH_STATE_W-1:0] eng_state_s6;
  input wire eng_stop_pending_s6;
  input wire [DUE_W-1:0] eng_stop_sample_lo_s6;
  input wire eng_held_valid_s6;
  input wire [DUE_W-1:0] eng_held_due_lo_s6;
  input wire [CARR_RATE_W-1:0] eng_held_carr_rate_s6;
  input wire [CODE_RATE_W-1:0] eng_held_code_rate_s6;
  input wire [STATUS_W-1:0] eng_held_status_s6;
  output wire eng_activate_s0;
  output wire eng_restart_apply_s0;
  output wire eng_commit_apply_s0;
  output wire eng_held_apply_s0;
  output wire eng_stage_defer_s0;
  output wire eng_stage_apply_s0;

  output wire cg_op_valid;
  output wire [SLOT_W-1:0] cg_op_slot;
  output wire cg_op_first;
  output wire [1:0] cg_op_advance;
  output wire [SEC_POS_W-1:0] cg_op_pilot_pos;
  output wire [SEC_POS_W-1:0] cg_op_data_pos;
  // The slot echo is checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cg_out_valid;
  input wire [SLOT_W-1:0] cg_out_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHIP_WINDOW-1:0] cg_win_data;
  input wire [CHIP_WINDOW-1:0] cg_win_data_valid;
  input wire [CHIP_WINDOW-1:0] cg_win_pilot;
  input wire [CHIP_WINDOW-1:0] cg_win_pilot_valid;
  input wire cg_sec_pilot;
  input wire cg_sec_data;
  input wire [CHIP_W-1:0] cg_chip;
  input wire cg_epoch;

  output wire eng_mbox_wr_valid;
  output wire [SLOT_W-1:0] eng_mbox_wr_slot;
  output wire [DR_W-1:0] eng_mbox_wr_data;
  output wire eng_cap_wr_valid;
  output wire [SLOT_W-1:0] eng_cap_wr_slot;
  output wire [MC_W-1:0] eng_cap_wr_data;
  output wire [SLOTS_PER_ENGINE-1:0] eng_post_hot;
  output wire [DUE_W-1:0] eng_post_sample_lo;
  output wire [SLOTS_PER_ENGINE*STATUS_W-1:0] eng_status_flat;
  output wire [SLOTS_PER_ENGINE*9-1:0] eng_last_dump_flat;
  output wire eng_sat;
  output wire eng_tap_valid;
  output wire [SLOT_W-1:0] eng_tap_slot;
  output wire [TAP_W-1:0] eng_tap_data;
  output wire eng_spacing;

  // Stage 0 applies
  wire eng_dumped_s0;
  wire eng_start_s0;
  wire eng_active_s0;
  wire eng_pilot_dump_s0;
  wire eng_restart_s0;
  wire eng_reload_s0;
  wire eng_clear_s0;
  wire [INPUT_SEL_W-1:0] eng_input_s0;
  wire [CARR_RATE_W-1:0] eng_carr_rate_s0;
  wire [CODE_RATE_W-1:0] eng_code_rate_s0;
  wire [STATUS_W-1:0] eng_status_s0;
  wire [TAPS_W-1:0] eng_taps_s0;
  wire [SEC_LEN_W-1:0] eng_pilot_len_field_s0;
  wire [SEC_LEN_W-1:0] eng_data_len_field_s0;
  wire [SEC_POS_W-1:0] eng_pilot_red_s0;
  wire [SEC_POS_W-1:0] eng_data_red_s0;

  // Slot and sample by stage
  wire eng_active_s2;
  wire eng_start_s2;
  wire [SLOT_W-1:0] eng_slot_s2;
  wire eng_active_s3;
  wire [SLOT_W-1:0] eng_slot_s3;
  wire eng_valid_s4;
  wire eng_active_s4;
  wire eng_start_s4;
  wire eng_clear_s4;
  wire eng_reload_s4;
  wire [SLOT_W-1:0] eng_slot_s4;
  wire [CH_STATE_W-1:0] eng_state_s4;
  wire [GEN_W-1:0] eng_gen_s4;
  wire eng_epoch_s4;
  wire [STATUS_W-1:0] eng_status_s4;
  wire eng_active_s5;
  wire [SLOT_W-1:0] eng_slot_s5;
  wire [GEN_W-1:0] eng_gen_s6;
  wire [SAMPLE_COUNT_W-1:0] eng_sample_next_s6;

  // Context reads of later stages
  wire [31:0] eng_ctx_cfg_s4;
  wire eng_ctx_wipe_s4;
  wire eng_ctx_polarity_s4;
  wire eng_ctx_long_s4;
  wire [31:0] eng_ctx_cfg_s6;
  wire [31:0] eng_ctx_sec_s6;
  wire eng_ctx_wipe_s6;
  wire eng_ctx_long_s6;
  wire eng_ctx_polarity_s6;
  wire [CARR_RATE_W-1:0] eng_ctx_carr_rate_s6;
  wire [CODE_RATE_W-1:0] eng_ctx_code_rate_s6;
  wire [STATUS_W-1:0] eng_ctx_status_s6;
  wire [SEC_POS_W-1:0] eng_ctx_pilot_off_s6;
  wire [SEC_POS_W-1:0] eng_ctx_data_off_s6;
  wire [LADDER_W-1:0] eng_ctx_warm_ladder_s6;
  wire eng_ctx_warm_s6;

  // NCOs
  wire [TAP_FRAC_W-1:0] eng_chip_frac_s1;
  wire [LO_INDEX_W-1:0] eng_lo_index_s1;
  wire [1:0] eng_advance_s2;
  wire [CARR_PHASE_W-1:0] eng_phase_s4;
  wire [CARR_CYCLES_W-1:0] eng_cycles_s4;
  wire [CODE_FRAC_W-1:0] eng_frac_s4;
  wire [CARR_RATE_W-1:0] eng_carr_rate_s4;
  wire [CODE_RATE_W-1:0] eng_code_rate_s4;

  // Wipe-off values
  wire eng_blank_s5;
  wire [NUM_ACC*WIPE_W-1:0] eng_value_i_s5;
  wire [NUM_ACC*WIPE_W-1:0] eng_value_q_s5;

  // Integration counting
  wire [SEC_POS_W-1:0] eng_pilot_eff_s2;
  wire [SEC_POS_W-1:0] eng_data_eff_s2;
  wire [SEC_POS_W-1:0] eng_pilot_eff_s4;
  wire eng_epoch_begin_s4;
  wire eng_pilot_fresh_s4;
  wire eng_data_fresh_s4;
  wire eng_pilot_done_s5;
  wire eng_dump_s6;
  wire eng_pilot_done_s6;
  wire eng_data_done_s6;
  wire eng_data_full_s6;
  wire eng_first_s6;
  wire [SEC_POS_W-1:0] eng_pilot_pos_s6;
  wire [SEC_POS_W-1:0] eng_data_pos_s6;
  wire [INT_LEN_W-1:0] eng_pilot_int_s6;
  wire [INT_LEN_W-1:0] eng_data_int_s6;
  wire eng_spacing_short_s6;
  wire eng_spacing_sync_s6;

  // Accumulators
  wire [ACCS_W-1:0] eng_sum_s6;
  wire [NUM_ACC-1:0] eng_sat_s6;
  wire [BLANK_COUNT_W-1:0] eng_blank_count_s6;

  // Code generator operation in stage 2
  assign cg_op_valid = eng_active_s2;
  assign cg_op_slot = eng_slot_s2;
  assign cg_op_first = eng_start_s2;
  assign cg_op_advance = eng_advance_s2;
  assign cg_op_pilot_pos = eng_pilot_eff_s2;
  assign cg_op_data_pos = eng_data_eff_s2;

  jnd_engine_context u_context (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .eng_valid_s0           (eng_valid_s0),
      .eng_slot_s0            (eng_slot_s0),
      .eng_state_s0           (eng_state_s0),
      .eng_commit_pending_s0  (eng_commit_pending_s0),
      .eng_restart_pending_s0 (eng_restart_pending_s0),
      .eng_stage_pending_s0   (eng_stage_pending_s0),
      .eng_held_valid_s0      (eng_held_valid_s0),
      .eng_held_ready_s0      (eng_held_ready_s0),
      .eng_held_carr_rate_s0  (eng_held_carr_rate_s0),
      .eng_held_code_rate_s0  (eng_held_code_rate_s0),
      .eng_held_status_s0     (eng_held_status_s0),
      .eng_held_stage_valid_s0(eng_held_stage_valid_s0),
      .eng_held_pilot_off_s0  (eng_held_pilot_off_s0),
      .eng_held_data_off_s0   (eng_held_data_off_s0),
      .eng_held_pilot_red_s0  (eng_held_pilot_red_s0),
      .eng_held_data_red_s0   (eng_held_data_red_s0),
      .eng_held_polarity_s0   (eng_held_polarity_s0),
      .eng_held_wipe_s0       (eng_held_wipe_s0),
      .eng_held_long_s0       (eng_held_long_s0),
      .eng_staged_cfg_s0      (eng_staged_cfg_s0),
      .eng_staged_taps_s0     (eng_staged_taps_s0),
      .eng_staged_carr_rate_s0(eng_staged_carr_rate_s0),
      .eng_staged_code_rate_s0(eng_staged_code_rate_s0),
      .eng_start_due_s0       (eng_start_due_s0),
      .eng_staged_warm_s0     (eng_staged_warm_s0),
      .eng_staged_pilot_red_s0(eng_staged_pilot_red_s0),
      .eng_staged_data_red_s0 (eng_staged_data_red_s0),
      .eng_staged_sec_s0      (eng_staged_sec_s0),
      .eng_dumped_s0          (eng_dumped_s0),
      .eng_start_s0           (eng_start_s0),
      .eng_active_s0          (eng_active_s0),
      .eng_pilot_dump_s0      (eng_pilot_dump_s0),
      .eng_restart_s0         (eng_restart_s0),
      .eng_reload_s0          (eng_reload_s0),
      .eng_clear_s0           (eng_clear_s0),
      .eng_activate_s0        (eng_activate_s0),
      .eng_restart_apply_s0   (eng_restart_apply_s0),
      .eng_commit_apply_s0    (eng_commit_apply_s0),
      .eng_held_apply_s0      (eng_held_apply_s0),
      .eng_stage_defer_s0     (eng_stage_defer_s0),
      .eng_stage_apply_s0     (eng_stage_apply_s0),
      .eng_input_s0           (eng_input_s0),
      .eng_carr_rate_s0       (eng_carr_rate_s0),
      .eng_code_rate_s0       (eng_code_rate_s0),
      .eng_status_s0          (eng_status_s0),
      .eng_taps_s0            (eng_taps_s0),
      .eng_pilot_len_field_s0 (eng_pilot_len_field_s0),
      .eng_data_len_field_s0  (eng_data_len_field_s0),
      .eng_pilot_red_s0       (eng_pilot_red_s0),
      .eng_data_red_s0        (eng_data_red_s0),
      .eng_slot_s4            (eng_slot_s4),
      .eng_ctx_cfg_s4         (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4        (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4    (eng_ctx_polarity_s4),
      .eng_ctx_long_s4        (eng_ctx_long_s4),
      .eng_slot_s6            (eng_slot_s6),
      .eng_ctx_cfg_s6         (eng_ctx_cfg_s6),
      .eng_ctx_sec_s6         (eng_ctx_sec_s6),
      .eng_ctx_wipe_s6        (eng_ctx_wipe_s6),
      .eng_ctx_long_s6        (eng_ctx_long_s6),
      .eng_ctx_polarity_s6    (eng_ctx_polarity_s6),
      .eng_ctx_carr_rate_s6   (eng_ctx_carr_rate_s6),
      .eng_ctx_code_rate_s6   (eng_ctx_code_rate_s6),
      .eng_ctx_status_s6      (eng_ctx_status_s6),
      .eng_ctx_pilot_off_s6   (eng_ctx_pilot_off_s6),
      .eng_ctx_data_off_s6    (eng_ctx_data_off_s6),
      .eng_ctx_warm_ladder_s6 (eng_ctx_warm_ladder_s6),
      .eng_ctx_warm_s6        (eng_ctx_warm_s6),
      .eng_status_flat        (eng_status_flat)
  );

  jnd_engine_carry u_carry (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_valid_s0        (eng_valid_s0),
      .eng_active_s0       (eng_active_s0),
      .eng_start_s0        (eng_start_s0),
      .eng_clear_s0        (eng_clear_s0),
      .eng_reload_s0       (eng_reload_s0),
      .eng_restart_s0      (eng_restart_s0),
      .eng_slot_s0         (eng_slot_s0),
      .eng_state_s0        (eng_state_s0),
      .eng_gen_s0          (eng_gen_s0),
      .eng_status_s0       (eng_status_s0),
      .eng_proc_epoch      (eng_proc_epoch),
      .eng_proc_sample_next(eng_proc_sample_next),
      .eng_active_s2       (eng_active_s2),
      .eng_start_s2        (eng_start_s2),
      .eng_slot_s2         (eng_slot_s2),
      .eng_active_s3       (eng_active_s3),
      .eng_slot_s3         (eng_slot_s3),
      .eng_valid_s4        (eng_valid_s4),
      .eng_active_s4       (eng_active_s4),
      .eng_start_s4        (eng_start_s4),
      .eng_clear_s4        (eng_clear_s4),
      .eng_reload_s4       (eng_reload_s4),
      .eng_slot_s4         (eng_slot_s4),
      .eng_state_s4        (eng_state_s4),
      .eng_gen_s4          (eng_gen_s4),
      .eng_epoch_s4        (eng_epoch_s4),
      .eng_status_s4       (eng_status_s4),
      .eng_active_s5       (eng_active_s5),
      .eng_slot_s5         (eng_slot_s5),
      .eng_slot_s6         (eng_slot_s6),
      .eng_gen_s6          (eng_gen_s6),
      .eng_sample_next_s6  (eng_sample_next_s6)
  );

  jnd_engine_nco u_nco (
      .clk                (clk),
      .eng_slot_s0        (eng_slot_s0),
      .eng_start_s0       (eng_start_s0),
      .eng_staged_phase_s0(eng_staged_phase_s0),
      .eng_staged_frac_s0 (eng_staged_frac_s0),
      .eng_carr_rate_s0   (eng_carr_rate_s0),
      .eng_code_rate_s0   (eng_code_rate_s0),
      .eng_active_s2      (eng_active_s2),
      .eng_slot_s2        (eng_slot_s2),
      .eng_active_s3      (eng_active_s3),
      .eng_slot_s3        (eng_slot_s3),
      .eng_active_s4      (eng_active_s4),
      .eng_slot_s4        (eng_slot_s4),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_advance_s2     (eng_advance_s2),
      .eng_phase_s4       (eng_phase_s4),
      .eng_cycles_s4      (eng_cycles_s4),
      .eng_frac_s4        (eng_frac_s4),
      .eng_carr_rate_s4   (eng_carr_rate_s4),
      .eng_code_rate_s4   (eng_code_rate_s4)
  );

  jnd_engine_wipe #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_wipe (
      .clk                (clk),
      .eng_input_s0       (eng_input_s0),
      .eng_taps_s0        (eng_taps_s0),
      .eng_proc_i         (eng_proc_i),
      .eng_proc_q         (eng_proc_q),
      .eng_proc_blank     (eng_proc_blank),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_frac_s4        (eng_frac_s4),
      .eng_ctx_cfg_s4     (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4    (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4(eng_ctx_polarity_s4),
      .cg_win_pilot       (cg_win_pilot),
      .cg_win_pilot_valid (cg_win_pilot_valid),
      .cg_win_data        (cg_win_data),
      .cg_win_data_valid  (cg_win_data_valid),
      .cg_sec_pilot       (cg_sec_pilot),
      .cg_sec_data        (cg_sec_data),
      .eng_blank_s5       (eng_blank_s5),
      .eng_value_i_s5     (eng_value_i_s5),
      .eng_value_q_s5     (eng_value_q_s5)
  );

  jnd_engine_count u_count (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_slot_s0           (eng_slot_s0),
      .eng_start_s0          (eng_start_s0),
      .eng_clear_s0          (eng_clear_s0),
      .eng_reload_s0         (eng_reload_s0),
      .eng_pilot_len_field_s0(eng_pilot_len_field_s0),
      .eng_data_len_field_s0 (eng_data_len_field_s0),
      .eng_pilot_red_s0      (eng_pilot_red_s0),
      .eng_data_red_s0       (eng_data_red_s0),
      .eng_active_s4         (eng_active_s4),
      .eng_start_s4          (eng_start_s4),
      .eng_clear_s4          (eng_clear_s4),
      .eng_reload_s4         (eng_reload_s4),
      .eng_slot_s4           (eng_slot_s4),
      .eng_ctx_cfg_s4        (eng_ctx_cfg_s4),
      .eng_ctx_long_s4       (eng_ctx_long_s4),
      .eng_active_s5         (eng_active_s5),
      .eng_slot_s5           (eng_slot_s5),
      .cg_epoch              (cg_epoch),
      .eng_dumped_s0         (eng_dumped_s0),
      .eng_pilot_eff_s2      (eng_pilot_eff_s2),
      .eng_data_eff_s2       (eng_data_eff_s2),
      .eng_pilot_eff_s4      (eng_pilot_eff_s4),
      .eng_epoch_begin_s4    (eng_epoch_begin_s4),
      .eng_pilot_fresh_s4    (eng_pilot_fresh_s4),
      .eng_data_fresh_s4     (eng_data_fresh_s4),
      .eng_pilot_done_s5     (eng_pilot_done_s5),
      .eng_dump_s6           (eng_dump_s6),
      .eng_pilot_done_s6     (eng_pilot_done_s6),
      .eng_data_done_s6      (eng_data_done_s6),
      .eng_data_full_s6      (eng_data_full_s6),
      .eng_first_s6          (eng_first_s6),
      .eng_pilot_pos_s6      (eng_pilot_pos_s6),
      .eng_data_pos_s6       (eng_data_pos_s6),
      .eng_pilot_int_s6      (eng_pilot_int_s6),
      .eng_data_int_s6       (eng_data_int_s6),
      .eng_spacing_short_s6  (eng_spacing_short_s6),
      .eng_spacing_sync_s6   (eng_spacing_sync_s6)
  );

  jnd_engine_acc u_acc (
      .clk               (clk),
      .eng_slot_s4       (eng_slot_s4),
      .eng_pilot_fresh_s4(eng_pilot_fresh_s4),
      .eng_data_fresh_s4 (eng_data_fresh_s4),
      .eng_active_s5     (eng_active_s5),
      .eng_slot_s5       (eng_slot_s5),
      .eng_blank_s5      (eng_blank_s5),
      .eng_value_i_s5    (eng_value_i_s5),
      .eng_value_q_s5    (eng_value_q_s5),
      .eng_sum_s6        (eng_sum_s6),
      .eng_sat_s6        (eng_sat_s6),
      .eng_blank_count_s6(eng_blank_count_s6)
  );

  jnd_engine_dump #(
      .ENGINE(ENGINE)
  ) u_dump (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_valid_s0          (eng_valid_s0),
      .eng_active_s0         (eng_active_s0),
      .eng_reload_s0         (eng_reload_s0),
      .eng_slot_s0           (eng_slot_s0),
      .eng_valid_s4          (eng_valid_s4),
      .eng_active_s4         (eng_active_s4),
      .eng_slot_s4           (eng_slot_s4),
      .eng_state_s4          (eng_state_s4),
      .eng_gen_s4            (eng_gen_s4),
      .eng_epoch_s4          (eng_epoch_s4),
      .eng_status_s4         (eng_status_s4),
      .eng_phase_s4          (eng_phase_s4),
      .eng_cycles_s4         (eng_cycles_s4),
      .eng_frac_s4           (eng_frac_s4),
      .eng_carr_rate_s4      (eng_carr_rate_s4),
      .eng_code_rate_s4      (eng_code_rate_s4),
      .eng_pilot_eff_s4      (eng_pilot_eff_s4),
      .eng_epoch_begin_s4    (eng_epoch_begin_s4),
      .eng_ctx_cfg_s4        (eng_ctx_cfg_s4),
      .cg_chip               (cg_chip),
      .eng_slot_s6           (eng_slot_s6),
      .eng_gen_s6            (eng_gen_s6),
      .eng_sample_next_s6    (eng_sample_next_s6),
      .eng_dump_s6           (eng_dump_s6),
      .eng_pilot_done_s6     (eng_pilot_done_s6),
      .eng_data_done_s6      (eng_data_done_s6),
      .eng_data_full_s6      (eng_data_full_s6),
      .eng_first_s6          (eng_first_s6),
      .eng_pilot_pos_s6      (eng_pilot_pos_s6),
      .eng_data_pos_s6       (eng_data_pos_s6),
      .eng_pilot_int_s6      (eng_pilot_int_s6),
      .eng_data_int_s6       (eng_data_int_s6),
      .eng_spacing_short_s6  (eng_spacing_short_s6),
      .eng_spacing_sync_s6   (eng_spacing_sync_s6),
      .eng_sum_s6            (eng_sum_s6),
      .eng_sat_s6            (eng_sat_s6),
      .eng_blank_count_s6    (eng_blank_count_s6),
      .eng_ctx_cfg_s6        (eng_ctx_cfg_s6),
      .eng_ctx_sec_s6        (eng_ctx_sec_s6),
      .eng_ctx_wipe_s6       (eng_ctx_wipe_s6),
      .eng_ctx_long_s6       (eng_ctx_long_s6),
      .eng_ctx_polarity_s6   (eng_ctx_polarity_s6),
      .eng_ctx_carr_rate_s6  (eng_ctx_carr_rate_s6),
      .eng_ctx_code_rate_s6  (eng_ctx_code_rate_s6),
      .eng_ctx_status_s6     (eng_ctx_status_s6),
      .eng_ctx_pilot_off_s6  (eng_ctx_pilot_off_s6),
      .eng_ctx_data_off_s6   (eng_ctx_data_off_s6),
      .eng_ctx_warm_ladder_s6(eng_ctx_warm_ladder_s6),
      .eng_ctx_warm_s6       (eng_ctx_warm_s6),
      .eng_state_s6          (eng_state_s6),
      .eng_stop_pending_s6   (eng_stop_pending_s6),
      .eng_stop_sample_lo_s6 (eng_stop_sample_lo_s6),
      .eng_held_valid_s6     (eng_held_valid_s6),
      .eng_held_due_lo_s6    (eng_held_due_lo_s6),
      .eng_held_carr_rate_s6 (eng_held_carr_rate_s6),
      .eng_held_code_rate_s6 (eng_held_code_rate_s6),
      .eng_held_status_s6    (eng_held_status_s6),
      .eng_cap_wr_valid      (eng_cap_wr_valid),
      .eng_cap_wr_slot       (eng_cap_wr_slot),
      .eng_cap_wr_data       (eng_cap_wr_data),
      .eng_tap_valid         (eng_tap_valid),
      .eng_tap_slot          (eng_tap_slot),
      .eng_tap_data          (eng_tap_data),
      .eng_mbox_wr_valid     (eng_mbox_wr_valid),
      .eng_mbox_wr_slot      (eng_mbox_wr_slot),
      .eng_mbox_wr_data      (eng_mbox_wr_data),
      .eng_post_hot          (eng_post_hot),
      .eng_post_sample_lo    (eng_post_sample_lo),
      .eng_last_dump_flat    (eng_last_dump_flat),
      .eng_sat               (eng_sat),
      .eng_spacing           (eng_spacing)
  );

endmodule
