// Correlator engine: eight channel slots time-shared on one pipeline.
// The engine latches the six conditioned samples and the sample count in
// phase 2 of every sample and then runs slot 0 to 7 through its pipeline in
// phases 3 to 10, so every slot sees the same sample and its state loop closes
// before the slot comes round again. Commands, shadows and loop updates are
// handled in jnd_engine_ctl, mailboxes and captures in jnd_engine_mbox.
module jnd_corr_engine (
    clk,
    rst_n,
    tb_tick,
    tb_sample_count,
    tb_epoch,
    cond_i,
    cond_q,
    cond_blank,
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
    eng_mbox_full,
    mbox_rd_valid,
    mbox_rd_slot,
    eng_mbox_rd_data,
    upd_valid,
    upd_data,
    cap_rd_valid,
    cap_rd_slot,
    eng_cap_rd_data,
    eng_late,
    eng_stale,
    eng_sat,
    eng_mbox_overrun,
    eng_spacing,
    eng_tap_valid,
    eng_tap_slot,
    eng_tap_data,
    mc_req_valid,
    mc_req_addr,
    mc_req_tag,
    mc_req_ready,
    mc_rsp_valid,
    mc_rsp_tag,
    mc_rsp_data,
    sc_req_valid,
    sc_req_addr,
    sc_req_tag,
    sc_req_ready,
    sc_rsp_valid,
    sc_rsp_tag,
    sc_rsp_data
);

  parameter integer ENGINE = 0;
  parameter integer NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam [SAMPLE_PHASE_W-1:0] LATCH_PHASE = 3'd2;
  localparam [SAMPLE_PHASE_W-1:0] FIRST_SLOT_PHASE = 3'd3;
  localparam [SLOT_W-1:0] RESET_SLOT = 3'd0 - FIRST_SLOT_PHASE;
  localparam [SLOT_W-1:0] TICK_SLOT = 3'd1 - FIRST_SLOT_PHASE;

  input wire clk;
  input wire rst_n;
  input wire tb_tick;
  input wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  input wire tb_epoch;
  input wire [MAX_INPUTS*CS_W-1:0] cond_i;
  input wire [MAX_INPUTS*CS_W-1:0] cond_q;
  input wire [MAX_INPUTS-1:0] cond_blank;
  input wire ctx_wr_valid;
  input wire [CHANNEL_W-1:0] ctx_wr_ch;
  input wire [CTX_WORD_W-1:0] ctx_wr_word;
  input wire [31:0] ctx_wr_data;
  output wire eng_ctx_wr_done;
  output wire eng_ctx_wr_refused;
  input wire ctx_rd_valid;
  input wire [CHANNEL_W-1:0] ctx_rd_ch;
  input wire [CTX_WORD_W-1:0] ctx_rd_word;
  output wire eng_ctx_rd_done;
  output wire [31:0] eng_ctx_rd_data;
  input wire cmd_valid;
  input wire [CHANNEL_W-1:0] cmd_ch;
  input wire [CMD_W-1:0] cmd_op;
  output wire eng_cmd_done;
  output wire eng_cmd_refused;
  output wire [SLOTS_PER_ENGINE-1:0] eng_mbox_full;
  input wire mbox_rd_valid;
  input wire [SLOT_W-1:0] mbox_rd_slot;
  output wire [DR_W-1:0] eng_mbox_rd_data;
  input wire upd_valid;
  input wire [UP_W-1:0] upd_data;
  input wire cap_rd_valid;
  input wire [SLOT_W-1:0] cap_rd_slot;
  output wire [MC_W-1:0] eng_cap_rd_data;
  output wire eng_late;
  output wire eng_stale;
  output wire eng_sat;
  output wire eng_mbox_overrun;
  output wire eng_spacing;
  output wire eng_tap_valid;
  output wire [SLOT_W-1:0] eng_tap_slot;
  output wire [TAP_W-1:0] eng_tap_data;
  output wire mc_req_valid;
  output wire [MCODE_ADDR_W-1:0] mc_req_addr;
  output wire [4:0] mc_req_tag;
  input wire mc_req_ready;
  input wire mc_rsp_valid;
  input wire [4:0] mc_rsp_tag;
  input wire [MCODE_WORD_W-1:0] mc_rsp_data;
  output wire sc_req_valid;
  output wire [SCODE_ADDR_W-1:0] sc_req_addr;
  output wire [4:0] sc_req_tag;
  input wire sc_req_ready;
  input wire sc_rsp_valid;
  input wire [4:0] sc_rsp_tag;
  input wire [SCODE_WORD_W-1:0] sc_rsp_data;

  // Sample phase, counted in a register and put back in step by every tick.
  // The tick itself only feeds registers, since input ports arrive late in
  // the cycle. Samples are latched only once a tick has set the phase, so after
  // a reset of the engine alone no slot runs out of step with the sample grid.
  reg [SAMPLE_PHASE_W-1:0] eng_phase_q;
  reg [SLOT_W-1:0] eng_slot_s0;
  reg eng_ticked;
  wire [SAMPLE_PHASE_W-1:0] eng_phase = eng_phase_q;
  wire eng_latch = (eng_phase == LATCH_PHASE);

  reg eng_valid_s0;
  reg [SAMPLE_COUNT_W-1:0] eng_count_q;
  reg [32:0] eng_count_low_next;
  reg [SAMPLE_COUNT_W-1:0] eng_proc_sample;
  reg [SAMPLE_COUNT_W-1:0] eng_proc_sample_next;
  reg eng_proc_epoch;
  reg [MAX_INPUTS*CS_W-1:0] eng_proc_i;
  reg [MAX_INPUTS*CS_W-1:0] eng_proc_q;
  reg [MAX_INPUTS-1:0] eng_proc_blank;

  // The stage 0 slot (slot 0 in phase 3, slot 7 in phase 2 of the next
  // sample) is counted in a register of its own, always the phase minus 3.
  // Synthesis merges the phase registers of the eight engines into one, and
  // a slot decoded from that register was the latest path of the block.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_phase_q  <= {SAMPLE_PHASE_W{1'b0}};
      eng_slot_s0  <= RESET_SLOT;
      eng_ticked   <= 1'b0;
      eng_valid_s0 <= 1'b0;
    end else begin
      eng_phase_q <= tb_tick ? 3'd1 : eng_phase_q + 1'b1;
      eng_slot_s0 <= tb_tick ? TICK_SLOT : eng_slot_s0 + 1'b1;
      if (tb_tick) begin
        eng_ticked <= 1'b1;
      end
      if (eng_latch && eng_ticked) begin
        eng_valid_s0 <= 1'b1;
      end
    end
  end

  // The next sample count is formed over phases 0 to 2, one 32-bit add a cycle
  always @(posedge clk) begin
    if (eng_phase == 3'd0) begin
      eng_count_q <= tb_sample_count;
    end
    if (eng_phase == 3'd1) begin
      eng_count_low_next <= {1'b0, eng_count_q[31:0]} + 33'd1;
    end
    if (eng_latch) begin
      eng_proc_sample <= eng_count_q;
      eng_proc_sample_next <= {
        eng_count_q[63:32] + {31'd0, eng_count_low_next[32]}, eng_count_low_next[31:0]
      };
      eng_proc_epoch <= tb_epoch;
      eng_proc_i <= cond_i;
      eng_proc_q <= cond_q;
      eng_proc_blank <= cond_blank;
    end
  end


  // Control and pipeline interface
  wire [CH_STATE_W-1:0] eng_state_s0;
  wire [GEN_W-1:0] eng_gen_s0;
  wire eng_commit_pending_s0;
  wire eng_restart_pending_s0;
  wire eng_stage_pending_s0;
  wire eng_held_valid_s0;
  wire eng_held_ready_s0;
  wire [CARR_RATE_W-1:0] eng_held_carr_rate_s0;
  wire [CODE_RATE_W-1:0] eng_held_code_rate_s0;
  wire [STATUS_W-1:0] eng_held_status_s0;
  wire eng_held_stage_valid_s0;
  wire [SEC_POS_W-1:0] eng_held_pilot_off_s0;
  wire [SEC_POS_W-1:0] eng_held_data_off_s0;
  wire [SEC_POS_W-1:0] eng_held_pilot_red_s0;
  wire [SEC_POS_W-1:0] eng_held_data_red_s0;
  wire eng_held_polarity_s0;
  wire eng_held_wipe_s0;
  wire eng_held_long_s0;
  wire [31:0] eng_staged_cfg_s0;
  wire [TAPS_W-1:0] eng_staged_taps_s0;
  wire [CARR_RATE_W-1:0] eng_staged_carr_rate_s0;
  wire [CODE_RATE_W-1:0] eng_staged_code_rate_s0;
  wire [CODE_FRAC_W-1:0] eng_staged_frac_s0;
  wire [CARR_START_W-1:0] eng_staged_phase_s0;
  wire eng_start_due_s0;
  wire [WARM_W-1:0] eng_staged_warm_s0;
  wire [SEC_POS_W-1:0] eng_staged_pilot_red_s0;
  wire [SEC_POS_W-1:0] eng_staged_data_red_s0;
  wire [31:0] eng_staged_sec_s0;
  wire [SLOT_W-1:0] eng_slot_s6;
  wire [CH_STATE_W-1:0] eng_state_s6;
  wire eng_stop_pending_s6;
  wire [DUE_W-1:0] eng_stop_sample_lo_s6;
  wire eng_held_valid_s6;
  wire [DUE_W-1:0] eng_held_due_lo_s6;
  wire [CARR_RATE_W-1:0] eng_held_carr_rate_s6;
  wire [CODE_RATE_W-1:0] eng_held_code_rate_s6;
  wire [STATUS_W-1:0] eng_held_status_s6;
  wire eng_activate_s0;
  wire eng_restart_apply_s0;
  wire eng_commit_apply_s0;
  wire eng_held_apply_s0;
  wire eng_stage_defer_s0;
  wire eng_stage_apply_s0;
  wire [SLOTS_PER_ENGINE*STATUS_W-1:0] eng_status_flat;
  wire [SLOTS_PER_ENGINE*9-1:0] eng_last_dump_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_post_hot;
  wire [DUE_W-1:0] eng_post_sample_lo;

  // Code generator interface
  wire cg_load_valid;
  wire [SLOT_W-1:0] cg_load_slot;
  wire [31:0] cg_load_cfg;
  wire [CHIP_W-1:0] cg_load_code_len;
  wire [LFSR_W-1:0] cg_load_pilot_a_taps;
  wire [LFSR_W-1:0] cg_load_pilot_b_taps;
  wire [LFSR_W-1:0] cg_load_pilot_a_init;
  wire [LFSR_W-1:0] cg_load_pilot_b_init;
  wire [31:0] cg_load_pilot_gen;
  wire [LFSR_W-1:0] cg_load_data_a_taps;
  wire [LFSR_W-1:0] cg_load_data_b_taps;
  wire [LFSR_W-1:0] cg_load_data_a_init;
  wire [LFSR_W-1:0] cg_load_data_b_init;
  wire [31:0] cg_load_data_gen;
  wire [31:0] cg_load_sec;
  wire [31:0] cg_load_a_short;
  // Read only by the bound checkers, which assert readiness at the start sample
  wire [SLOTS_PER_ENGINE-1:0] cg_ready;
  wire cg_op_valid;
  wire [SLOT_W-1:0] cg_op_slot;
  wire cg_op_first;
  wire [1:0] cg_op_advance;
  wire [SEC_POS_W-1:0] cg_op_pilot_pos;
  wire [SEC_POS_W-1:0] cg_op_data_pos;
  wire cg_out_valid;
  wire [SLOT_W-1:0] cg_out_slot;
  wire [CHIP_WINDOW-1:0] cg_win_pilot;
  wire [CHIP_WINDOW-1:0] cg_win_pilot_valid;
  wire [CHIP_WINDOW-1:0] cg_win_data;
  wire [CHIP_WINDOW-1:0] cg_win_data_valid;
  wire cg_sec_pilot;
  wire cg_sec_data;
  wire [CHIP_W-1:0] cg_chip;
  wire cg_epoch;

  // Mailbox and capture writes
  wire eng_mbox_wr_valid;
  wire [SLOT_W-1:0] eng_mbox_wr_slot;
  wire [DR_W-1:0] eng_mbox_wr_data;
  wire eng_cap_wr_valid;
  wire [SLOT_W-1:0] eng_cap_wr_slot;
  wire [MC_W-1:0] eng_cap_wr_data;

  jnd_engine_ctl #(
      .ENGINE    (ENGINE),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_ctl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .eng_phase              (eng_phase),
      .eng_latch              (eng_latch),
      .tb_sample_lo           (tb_sample_count[DUE_W-1:0]),
      .eng_proc_sample        (eng_proc_sample),
      .eng_latch_sample       (eng_count_q),
      .ctx_wr_valid           (ctx_wr_valid),
      .ctx_wr_ch              (ctx_wr_ch),
      .ctx_wr_word            (ctx_wr_word),
      .ctx_wr_data            (ctx_wr_data),
      .eng_ctx_wr_done        (eng_ctx_wr_done),
      .eng_ctx_wr_refused     (eng_ctx_wr_refused),
      .ctx_rd_valid           (ctx_rd_valid),
      .ctx_rd_ch              (ctx_rd_ch),
      .ctx_rd_word            (ctx_rd_word),
      .eng_ctx_rd_done        (eng_ctx_rd_done),
      .eng_ctx_rd_data        (eng_ctx_rd_data),
      .cmd_valid              (cmd_valid),
      .cmd_ch                 (cmd_ch),
      .cmd_op                 (cmd_op),
      .eng_cmd_done           (eng_cmd_done),
      .eng_cmd_refused        (eng_cmd_refused),
      .upd_valid              (upd_valid),
      .upd_data               (upd_data),
      .eng_late               (eng_late),
      .eng_stale              (eng_stale),
      .cg_load_valid          (cg_load_valid),
      .cg_load_slot           (cg_load_slot),
      .cg_load_cfg            (cg_load_cfg),
      .cg_load_code_len       (cg_load_code_len),
      .cg_load_pilot_a_taps   (cg_load_pilot_a_taps),
      .cg_load_pilot_b_taps   (cg_load_pilot_b_taps),
      .cg_load_pilot_a_init   (cg_load_pilot_a_init),
      .cg_load_pilot_b_init   (cg_load_pilot_b_init),
      .cg_load_pilot_gen      (cg_load_pilot_gen),
      .cg_load_data_a_taps    (cg_load_data_a_taps),
      .cg_load_data_b_taps    (cg_load_data_b_taps),
      .cg_load_data_a_init    (cg_load_data_a_init),
      .cg_load_data_b_init    (cg_load_data_b_init),
      .cg_load_data_gen       (cg_load_data_gen),
      .cg_load_sec            (cg_load_sec),
      .cg_load_a_short        (cg_load_a_short),
      .eng_status_flat        (eng_status_flat),
      .eng_last_dump_flat     (eng_last_dump_flat),
      .eng_post_hot           (eng_post_hot),
      .eng_post_sample_lo     (eng_post_sample_lo),
      .eng_slot_s0            (eng_slot_s0),
      .eng_state_s0           (eng_state_s0),
      .eng_gen_s0             (eng_gen_s0),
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
      .eng_staged_frac_s0     (eng_staged_frac_s0),
      .eng_staged_phase_s0    (eng_staged_phase_s0),
      .eng_start_due_s0       (eng_start_due_s0),
      .eng_staged_warm_s0     (eng_staged_warm_s0),
      .eng_staged_pilot_red_s0(eng_staged_pilot_red_s0),
      .eng_staged_data_red_s0 (eng_staged_data_red_s0),
      .eng_staged_sec_s0      (eng_staged_sec_s0),
      .eng_slot_s6            (eng_slot_s6),
      .eng_state_s6           (eng_state_s6),
      .eng_stop_pending_s6    (eng_stop_pending_s6),
      .eng_stop_sample_lo_s6  (eng_stop_sample_lo_s6),
      .eng_held_valid_s6      (eng_held_valid_s6),
      .eng_held_due_lo_s6     (eng_held_due_lo_s6),
      .eng_held_carr_rate_s6  (eng_held_carr_rate_s6),
      .eng_held_code_rate_s6  (eng_held_code_rate_s6),
      .eng_held_status_s6     (eng_held_status_s6),
      .eng_valid_s0           (eng_valid_s0),
      .eng_activate_s0        (eng_activate_s0),
      .eng_restart_apply_s0   (eng_restart_apply_s0),
      .eng_commit_apply_s0    (eng_commit_apply_s0),
      .eng_held_apply_s0      (eng_held_apply_s0),
      .eng_stage_defer_s0     (eng_stage_defer_s0),
      .eng_stage_apply_s0     (eng_stage_apply_s0)
  );

  jnd_engine_pipe #(
      .ENGINE    (ENGINE),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .eng_proc_sample_next   (eng_proc_sample_next),
      .eng_proc_epoch         (eng_proc_epoch),
      .eng_proc_i             (eng_proc_i),
      .eng_proc_q             (eng_proc_q),
      .eng_proc_blank         (eng_proc_blank),
      .eng_valid_s0           (eng_valid_s0),
      .eng_slot_s0            (eng_slot_s0),
      .eng_state_s0           (eng_state_s0),
      .eng_gen_s0             (eng_gen_s0),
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
      .eng_staged_frac_s0     (eng_staged_frac_s0),
      .eng_staged_phase_s0    (eng_staged_phase_s0),
      .eng_start_due_s0       (eng_start_due_s0),
      .eng_staged_warm_s0     (eng_staged_warm_s0),
      .eng_staged_pilot_red_s0(eng_staged_pilot_red_s0),
      .eng_staged_data_red_s0 (eng_staged_data_red_s0),
      .eng_staged_sec_s0      (eng_staged_sec_s0),
      .eng_slot_s6            (eng_slot_s6),
      .eng_state_s6           (eng_state_s6),
      .eng_stop_pending_s6    (eng_stop_pending_s6),
      .eng_stop_sample_lo_s6  (eng_stop_sample_lo_s6),
      .eng_held_valid_s6      (eng_held_valid_s6),
      .eng_held_due_lo_s6     (eng_held_due_lo_s6),
      .eng_held_carr_rate_s6  (eng_held_carr_rate_s6),
      .eng_held_code_rate_s6  (eng_held_code_rate_s6),
      .eng_held_status_s6     (eng_held_status_s6),
      .eng_activate_s0        (eng_activate_s0),
      .eng_restart_apply_s0   (eng_restart_apply_s0),
      .eng_commit_apply_s0    (eng_commit_apply_s0),
      .eng_held_apply_s0      (eng_held_apply_s0),
      .eng_stage_defer_s0     (eng_stage_defer_s0),
      .eng_stage_apply_s0     (eng_stage_apply_s0),
      .cg_op_valid            (cg_op_valid),
      .cg_op_slot             (cg_op_slot),
      .cg_op_first            (cg_op_first),
      .cg_op_advance          (cg_op_advance),
      .cg_op_pilot_pos        (cg_op_pilot_pos),
      .cg_op_data_pos         (cg_op_data_pos),
      .cg_out_valid           (cg_out_valid),
      .cg_out_slot            (cg_out_slot),
      .cg_win_pilot           (cg_win_pilot),
      .cg_win_pilot_valid     (cg_win_pilot_valid),
      .cg_win_data            (cg_win_data),
      .cg_win_data_valid      (cg_win_data_valid),
      .cg_sec_pilot           (cg_sec_pilot),
      .cg_sec_data            (cg_sec_data),
      .cg_chip                (cg_chip),
      .cg_epoch               (cg_epoch),
      .eng_mbox_wr_valid      (eng_mbox_wr_valid),
      .eng_mbox_wr_slot       (eng_mbox_wr_slot),
      .eng_mbox_wr_data       (eng_mbox_wr_data),
      .eng_cap_wr_valid       (eng_cap_wr_valid),
      .eng_cap_wr_slot        (eng_cap_wr_slot),
      .eng_cap_wr_data        (eng_cap_wr_data),
      .eng_post_hot           (eng_post_hot),
      .eng_post_sample_lo     (eng_post_sample_lo),
      .eng_status_flat        (eng_status_flat),
      .eng_last_dump_flat     (eng_last_dump_flat),
      .eng_sat                (eng_sat),
      .eng_tap_valid          (eng_tap_valid),
      .eng_tap_slot           (eng_tap_slot),
      .eng_tap_data           (eng_tap_data),
      .eng_spacing            (eng_spacing)
  );

  jnd_engine_mbox u_mbox (
      .clk              (clk),
      .rst_n            (rst_n),
      .eng_mbox_wr_valid(eng_mbox_wr_valid),
      .eng_mbox_wr_slot (eng_mbox_wr_slot),
      .eng_mbox_wr_data (eng_mbox_wr_data),
      .eng_cap_wr_valid (eng_cap_wr_valid),
      .eng_cap_wr_slot  (eng_cap_wr_slot),
      .eng_cap_wr_data  (eng_cap_wr_data),
      .eng_mbox_full    (eng_mbox_full),
      .mbox_rd_valid    (mbox_rd_valid),
      .mbox_rd_slot     (mbox_rd_slot),
      .eng_mbox_rd_data (eng_mbox_rd_data),
      .cap_rd_valid     (cap_rd_valid),
      .cap_rd_slot      (cap_rd_slot),
      .eng_cap_rd_data  (eng_cap_rd_data),
      .eng_mbox_overrun (eng_mbox_overrun)
  );

  jnd_code_gen u_code_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cg_load_valid       (cg_load_valid),
      .cg_load_slot        (cg_load_slot),
      .cg_load_cfg         (cg_load_cfg),
      .cg_load_code_len    (cg_load_code_len),
      .cg_load_pilot_a_taps(cg_load_pilot_a_taps),
      .cg_load_pilot_b_taps(cg_load_pilot_b_taps),
      .cg_load_pilot_a_init(cg_load_pilot_a_init),
      .cg_load_pilot_b_init(cg_load_pilot_b_init),
      .cg_load_pilot_gen   (cg_load_pilot_gen),
      .cg_load_data_a_taps (cg_load_data_a_taps),
      .cg_load_data_b_taps (cg_load_data_b_taps),
      .cg_load_data_a_init (cg_load_data_a_init),
      .cg_load_data_b_init (cg_load_data_b_init),
      .cg_load_data_gen    (cg_load_data_gen),
      .cg_load_sec         (cg_load_sec),
      .cg_load_a_short     (cg_load_a_short),
      .cg_ready            (cg_ready),
      .cg_op_valid         (cg_op_valid),
      .cg_op_slot          (cg_op_slot),
      .cg_op_first         (cg_op_first),
      .cg_op_advance       (cg_op_advance),
      .cg_op_pilot_pos     (cg_op_pilot_pos),
      .cg_op_data_pos      (cg_op_data_pos),
      .cg_out_valid        (cg_out_valid),
      .cg_out_slot         (cg_out_slot),
      .cg_win_pilot        (cg_win_pilot),
      .cg_win_pilot_valid  (cg_win_pilot_valid),
      .cg_win_data         (cg_win_data),
      .cg_win_data_valid   (cg_win_data_valid),
      .cg_sec_pilot        (cg_sec_pilot),
      .cg_sec_data         (cg_sec_data),
      .cg_chip             (cg_chip),
      .cg_epoch            (cg_epoch),
      .mc_req_valid        (mc_req_valid),
      .mc_req_addr         (mc_req_addr),
      .mc_req_tag          (mc_req_tag),
      .mc_req_ready        (mc_req_ready),
      .mc_rsp_valid        (mc_rsp_valid),
      .mc_rsp_tag          (mc_rsp_tag),
      .mc_rsp_data         (mc_rsp_data),
      .sc_req_valid        (sc_req_valid),
      .sc_req_addr         (sc_req_addr),
      .sc_req_tag          (sc_req_tag),
      .sc_req_ready        (sc_req_ready),
      .sc_rsp_valid        (sc_rsp_valid),
      .sc_rsp_tag          (sc_rsp_tag),
      .sc_rsp_data         (sc_rsp_data)
  );

endmodule
