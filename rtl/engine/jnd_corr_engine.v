// Correlator engine: eight channel slots time-shared on one pipeline.
// The engine latches the four conditioned samples and the sample count in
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

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam [SAMPLE_PHASE_W-1:0] LATCH_PHASE = 3'd2;
  localparam [SAMPLE_PHASE_W-1:0] FIRST_SLOT_PHASE = 3'd3;

  input wire clk;
  input wire rst_n;
  input wire tb_tick;
  input wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  input wire tb_epoch;
  input wire [NUM_INPUTS*CS_W-1:0] cond_i;
  input wire [NUM_INPUTS*CS_W-1:0] cond_q;
  input wire [NUM_INPUTS-1:0] cond_blank;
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
  // The tick itself only feeds the counter, since input ports arrive late in
  // the cycle.
  reg [SAMPLE_PHASE_W-1:0] phase_q;
  wire [SAMPLE_PHASE_W-1:0] eng_phase = phase_q;
  wire eng_latch = (eng_phase == LATCH_PHASE);

  reg proc_valid;
  reg [SAMPLE_COUNT_W-1:0] count_q;
  reg [32:0] count_low_next;
  reg [SAMPLE_COUNT_W-1:0] proc_sample;
  reg [SAMPLE_COUNT_W-1:0] proc_sample_next;
  reg proc_epoch;
  reg [NUM_INPUTS*CS_W-1:0] proc_i;
  reg [NUM_INPUTS*CS_W-1:0] proc_q;
  reg [NUM_INPUTS-1:0] proc_blank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {SAMPLE_PHASE_W{1'b0}};
      proc_valid <= 1'b0;
    end else begin
      phase_q <= tb_tick ? 3'd1 : phase_q + 1'b1;
      if (eng_latch) begin
        proc_valid <= 1'b1;
      end
    end
  end

  // The next sample count is formed over phases 0 to 2, one 32-bit add a cycle
  always @(posedge clk) begin
    if (eng_phase == 3'd0) begin
      count_q <= tb_sample_count;
    end
    if (eng_phase == 3'd1) begin
      count_low_next <= {1'b0, count_q[31:0]} + 33'd1;
    end
    if (eng_latch) begin
      proc_sample <= count_q;
      proc_sample_next <= {count_q[63:32] + {31'd0, count_low_next[32]}, count_low_next[31:0]};
      proc_epoch <= tb_epoch;
      proc_i <= cond_i;
      proc_q <= cond_q;
      proc_blank <= cond_blank;
    end
  end

  // Stage 0 slot: phase 3 is slot 0, phase 2 of the next sample slot 7
  wire [SLOT_W-1:0] rd_slot = eng_phase - FIRST_SLOT_PHASE;

  // Control and pipeline interface
  wire [CH_STATE_W-1:0] rd_state;
  wire [GEN_W-1:0] rd_gen;
  wire rd_commit;
  wire rd_restart;
  wire rd_stage_pending;
  wire rd_held_valid;
  wire [DUE_W-1:0] rd_held_due_lo;
  wire [CARR_RATE_W-1:0] rd_held_carr_rate;
  wire [CODE_RATE_W-1:0] rd_held_code_rate;
  wire [STATUS_W-1:0] rd_held_status;
  wire rd_held_stage_valid;
  wire [SEC_POS_W-1:0] rd_held_pilot_off;
  wire [SEC_POS_W-1:0] rd_held_data_off;
  wire [SEC_POS_W-1:0] rd_held_pilot_off_red;
  wire [SEC_POS_W-1:0] rd_held_data_off_red;
  wire rd_held_polarity;
  wire rd_held_wipe;
  wire rd_held_long;
  wire [31:0] rd_stg_cfg;
  wire [TAPS_W-1:0] rd_stg_taps;
  wire [CARR_RATE_W-1:0] rd_stg_carr_rate;
  wire [CODE_RATE_W-1:0] rd_stg_code_rate;
  wire [CODE_FRAC_W-1:0] rd_stg_frac;
  wire [CARR_START_W-1:0] rd_stg_phase;
  wire [SAMPLE_COUNT_W-1:0] rd_stg_sample;
  wire [WARM_W-1:0] rd_stg_warm;
  wire [SEC_POS_W-1:0] rd_stg_pilot_off_red;
  wire [SEC_POS_W-1:0] rd_stg_data_off_red;
  wire [31:0] rd_stg_sec;
  wire [SLOT_W-1:0] wb_slot;
  wire [CH_STATE_W-1:0] wb_state;
  wire wb_stop_pending;
  wire [DUE_W-1:0] wb_stop_sample_lo;
  wire wb_held_valid;
  wire [DUE_W-1:0] wb_held_due_lo;
  wire [CARR_RATE_W-1:0] wb_held_carr_rate;
  wire [CODE_RATE_W-1:0] wb_held_code_rate;
  wire r_activate;
  wire r_restart_apply;
  wire r_commit_apply;
  wire r_held_apply;
  wire r_stage_defer;
  wire r_stage_apply;
  wire [SLOTS_PER_ENGINE*STATUS_W-1:0] pipe_status_flat;
  wire [SLOTS_PER_ENGINE*9-1:0] pipe_last_dump_flat;
  wire pipe_post_valid;
  wire [SLOT_W-1:0] pipe_post_slot;
  wire [DUE_W-1:0] pipe_post_sample_lo;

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
  wire mbox_wr_valid;
  wire [SLOT_W-1:0] mbox_wr_slot;
  wire [DR_W-1:0] mbox_wr_data;
  wire cap_wr_valid;
  wire [SLOT_W-1:0] cap_wr_slot;
  wire [MC_W-1:0] cap_wr_data;

  jnd_engine_ctl #(
      .ENGINE(ENGINE)
  ) u_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .eng_phase            (eng_phase),
      .eng_latch            (eng_latch),
      .tb_sample_lo         (tb_sample_count[DUE_W-1:0]),
      .proc_sample          (proc_sample),
      .ctx_wr_valid         (ctx_wr_valid),
      .ctx_wr_ch            (ctx_wr_ch),
      .ctx_wr_word          (ctx_wr_word),
      .ctx_wr_data          (ctx_wr_data),
      .eng_ctx_wr_done      (eng_ctx_wr_done),
      .eng_ctx_wr_refused   (eng_ctx_wr_refused),
      .ctx_rd_valid         (ctx_rd_valid),
      .ctx_rd_ch            (ctx_rd_ch),
      .ctx_rd_word          (ctx_rd_word),
      .eng_ctx_rd_done      (eng_ctx_rd_done),
      .eng_ctx_rd_data      (eng_ctx_rd_data),
      .cmd_valid            (cmd_valid),
      .cmd_ch               (cmd_ch),
      .cmd_op               (cmd_op),
      .eng_cmd_done         (eng_cmd_done),
      .eng_cmd_refused      (eng_cmd_refused),
      .upd_valid            (upd_valid),
      .upd_data             (upd_data),
      .eng_late             (eng_late),
      .eng_stale            (eng_stale),
      .cg_load_valid        (cg_load_valid),
      .cg_load_slot         (cg_load_slot),
      .cg_load_cfg          (cg_load_cfg),
      .cg_load_code_len     (cg_load_code_len),
      .cg_load_pilot_a_taps (cg_load_pilot_a_taps),
      .cg_load_pilot_b_taps (cg_load_pilot_b_taps),
      .cg_load_pilot_a_init (cg_load_pilot_a_init),
      .cg_load_pilot_b_init (cg_load_pilot_b_init),
      .cg_load_pilot_gen    (cg_load_pilot_gen),
      .cg_load_data_a_taps  (cg_load_data_a_taps),
      .cg_load_data_b_taps  (cg_load_data_b_taps),
      .cg_load_data_a_init  (cg_load_data_a_init),
      .cg_load_data_b_init  (cg_load_data_b_init),
      .cg_load_data_gen     (cg_load_data_gen),
      .cg_load_sec          (cg_load_sec),
      .cg_load_a_short      (cg_load_a_short),
      .pipe_status_flat     (pipe_status_flat),
      .pipe_last_dump_flat  (pipe_last_dump_flat),
      .pipe_post_valid      (pipe_post_valid),
      .pipe_post_slot       (pipe_post_slot),
      .pipe_post_sample_lo  (pipe_post_sample_lo),
      .rd_slot              (rd_slot),
      .rd_state             (rd_state),
      .rd_gen               (rd_gen),
      .rd_commit            (rd_commit),
      .rd_restart           (rd_restart),
      .rd_stage_pending     (rd_stage_pending),
      .rd_held_valid        (rd_held_valid),
      .rd_held_due_lo       (rd_held_due_lo),
      .rd_held_carr_rate    (rd_held_carr_rate),
      .rd_held_code_rate    (rd_held_code_rate),
      .rd_held_status       (rd_held_status),
      .rd_held_stage_valid  (rd_held_stage_valid),
      .rd_held_pilot_off    (rd_held_pilot_off),
      .rd_held_data_off     (rd_held_data_off),
      .rd_held_pilot_off_red(rd_held_pilot_off_red),
      .rd_held_data_off_red (rd_held_data_off_red),
      .rd_held_polarity     (rd_held_polarity),
      .rd_held_wipe         (rd_held_wipe),
      .rd_held_long         (rd_held_long),
      .rd_stg_cfg           (rd_stg_cfg),
      .rd_stg_taps          (rd_stg_taps),
      .rd_stg_carr_rate     (rd_stg_carr_rate),
      .rd_stg_code_rate     (rd_stg_code_rate),
      .rd_stg_frac          (rd_stg_frac),
      .rd_stg_phase         (rd_stg_phase),
      .rd_stg_sample        (rd_stg_sample),
      .rd_stg_warm          (rd_stg_warm),
      .rd_stg_pilot_off_red (rd_stg_pilot_off_red),
      .rd_stg_data_off_red  (rd_stg_data_off_red),
      .rd_stg_sec           (rd_stg_sec),
      .wb_slot              (wb_slot),
      .wb_state             (wb_state),
      .wb_stop_pending      (wb_stop_pending),
      .wb_stop_sample_lo    (wb_stop_sample_lo),
      .wb_held_valid        (wb_held_valid),
      .wb_held_due_lo       (wb_held_due_lo),
      .wb_held_carr_rate    (wb_held_carr_rate),
      .wb_held_code_rate    (wb_held_code_rate),
      .r_valid              (proc_valid),
      .r_activate           (r_activate),
      .r_restart_apply      (r_restart_apply),
      .r_commit_apply       (r_commit_apply),
      .r_held_apply         (r_held_apply),
      .r_stage_defer        (r_stage_defer),
      .r_stage_apply        (r_stage_apply)
  );

  jnd_engine_pipe #(
      .ENGINE(ENGINE)
  ) u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .proc_sample          (proc_sample),
      .proc_sample_next     (proc_sample_next),
      .proc_epoch           (proc_epoch),
      .proc_i               (proc_i),
      .proc_q               (proc_q),
      .proc_blank           (proc_blank),
      .r_valid              (proc_valid),
      .rd_slot              (rd_slot),
      .rd_state             (rd_state),
      .rd_gen               (rd_gen),
      .rd_commit            (rd_commit),
      .rd_restart           (rd_restart),
      .rd_stage_pending     (rd_stage_pending),
      .rd_held_valid        (rd_held_valid),
      .rd_held_due_lo       (rd_held_due_lo),
      .rd_held_carr_rate    (rd_held_carr_rate),
      .rd_held_code_rate    (rd_held_code_rate),
      .rd_held_status       (rd_held_status),
      .rd_held_stage_valid  (rd_held_stage_valid),
      .rd_held_pilot_off    (rd_held_pilot_off),
      .rd_held_data_off     (rd_held_data_off),
      .rd_held_pilot_off_red(rd_held_pilot_off_red),
      .rd_held_data_off_red (rd_held_data_off_red),
      .rd_held_polarity     (rd_held_polarity),
      .rd_held_wipe         (rd_held_wipe),
      .rd_held_long         (rd_held_long),
      .rd_stg_cfg           (rd_stg_cfg),
      .rd_stg_taps          (rd_stg_taps),
      .rd_stg_carr_rate     (rd_stg_carr_rate),
      .rd_stg_code_rate     (rd_stg_code_rate),
      .rd_stg_frac          (rd_stg_frac),
      .rd_stg_phase         (rd_stg_phase),
      .rd_stg_sample        (rd_stg_sample),
      .rd_stg_warm          (rd_stg_warm),
      .rd_stg_pilot_off_red (rd_stg_pilot_off_red),
      .rd_stg_data_off_red  (rd_stg_data_off_red),
      .rd_stg_sec           (rd_stg_sec),
      .wb_slot              (wb_slot),
      .wb_state             (wb_state),
      .wb_stop_pending      (wb_stop_pending),
      .wb_stop_sample_lo    (wb_stop_sample_lo),
      .wb_held_valid        (wb_held_valid),
      .wb_held_due_lo       (wb_held_due_lo),
      .wb_held_carr_rate    (wb_held_carr_rate),
      .wb_held_code_rate    (wb_held_code_rate),
      .r_activate           (r_activate),
      .r_restart_apply      (r_restart_apply),
      .r_commit_apply       (r_commit_apply),
      .r_held_apply         (r_held_apply),
      .r_stage_defer        (r_stage_defer),
      .r_stage_apply        (r_stage_apply),
      .cg_op_valid          (cg_op_valid),
      .cg_op_slot           (cg_op_slot),
      .cg_op_first          (cg_op_first),
      .cg_op_advance        (cg_op_advance),
      .cg_op_pilot_pos      (cg_op_pilot_pos),
      .cg_op_data_pos       (cg_op_data_pos),
      .cg_out_valid         (cg_out_valid),
      .cg_out_slot          (cg_out_slot),
      .cg_win_pilot         (cg_win_pilot),
      .cg_win_pilot_valid   (cg_win_pilot_valid),
      .cg_win_data          (cg_win_data),
      .cg_win_data_valid    (cg_win_data_valid),
      .cg_sec_pilot         (cg_sec_pilot),
      .cg_sec_data          (cg_sec_data),
      .cg_chip              (cg_chip),
      .cg_epoch             (cg_epoch),
      .mbox_wr_valid        (mbox_wr_valid),
      .mbox_wr_slot         (mbox_wr_slot),
      .mbox_wr_data         (mbox_wr_data),
      .cap_wr_valid         (cap_wr_valid),
      .cap_wr_slot          (cap_wr_slot),
      .cap_wr_data          (cap_wr_data),
      .pipe_post_valid      (pipe_post_valid),
      .pipe_post_slot       (pipe_post_slot),
      .pipe_post_sample_lo  (pipe_post_sample_lo),
      .pipe_status_flat     (pipe_status_flat),
      .pipe_last_dump_flat  (pipe_last_dump_flat),
      .eng_sat              (eng_sat)
  );

  jnd_engine_mbox u_mbox (
      .clk             (clk),
      .rst_n           (rst_n),
      .mbox_wr_valid   (mbox_wr_valid),
      .mbox_wr_slot    (mbox_wr_slot),
      .mbox_wr_data    (mbox_wr_data),
      .cap_wr_valid    (cap_wr_valid),
      .cap_wr_slot     (cap_wr_slot),
      .cap_wr_data     (cap_wr_data),
      .eng_mbox_full   (eng_mbox_full),
      .mbox_rd_valid   (mbox_rd_valid),
      .mbox_rd_slot    (mbox_rd_slot),
      .eng_mbox_rd_data(eng_mbox_rd_data),
      .cap_rd_valid    (cap_rd_valid),
      .cap_rd_slot     (cap_rd_slot),
      .eng_cap_rd_data (eng_cap_rd_data),
      .eng_mbox_overrun(eng_mbox_overrun)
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
