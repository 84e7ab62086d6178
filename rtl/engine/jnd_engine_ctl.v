// Engine control: channel shadows, commands, channel states and held loop updates.
// A command is decided in phases 3 and 4 of sample m and parked in a hold
// register that the sample latch at the end of phase 2 of sample m+1 applies, so
// every command acts from sample m+1 whatever the slot. Loop updates pass a
// three-stage intake that reduces their secondary offsets and checks the
// generation, then wait per slot until the slot pipeline applies them.
module jnd_engine_ctl (
    clk,
    rst_n,
    eng_phase,
    eng_latch,
    tb_sample_lo,
    proc_sample,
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
    pipe_status_flat,
    pipe_last_dump_flat,
    pipe_post_valid,
    pipe_post_slot,
    pipe_post_sample_lo,
    rd_slot,
    rd_state,
    rd_gen,
    rd_commit,
    rd_restart,
    rd_stage_pending,
    rd_held_valid,
    rd_held_due_lo,
    rd_held_carr_rate,
    rd_held_code_rate,
    rd_held_status,
    rd_held_stage_valid,
    rd_held_pilot_off,
    rd_held_data_off,
    rd_held_pilot_off_red,
    rd_held_data_off_red,
    rd_held_polarity,
    rd_held_wipe,
    rd_held_long,
    rd_stg_cfg,
    rd_stg_taps,
    rd_stg_carr_rate,
    rd_stg_code_rate,
    rd_stg_frac,
    rd_stg_phase,
    rd_stg_sample,
    rd_stg_warm,
    rd_stg_pilot_off_red,
    rd_stg_data_off_red,
    rd_stg_sec,
    wb_slot,
    wb_state,
    wb_stop_pending,
    wb_stop_sample_lo,
    wb_held_valid,
    wb_held_due_lo,
    wb_held_carr_rate,
    wb_held_code_rate,
    r_valid,
    r_activate,
    r_restart_apply,
    r_commit_apply,
    r_held_apply,
    r_stage_defer,
    r_stage_apply
);

  parameter integer ENGINE = 0;

  `include "jnd_defs.vh"

  localparam integer SHADOW_WORDS = CTX_RESTART_LAST + 1;
  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam [ENGINE_W-1:0] ENGINE_ID = ENGINE[ENGINE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_PHASE_W-1:0] eng_phase;
  input wire eng_latch;
  input wire [DUE_W-1:0] tb_sample_lo;
  input wire [SAMPLE_COUNT_W-1:0] proc_sample;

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

  input wire [SLOTS_PER_ENGINE*STATUS_W-1:0] pipe_status_flat;
  input wire [SLOTS_PER_ENGINE*9-1:0] pipe_last_dump_flat;
  input wire pipe_post_valid;
  input wire [SLOT_W-1:0] pipe_post_slot;
  input wire [DUE_W-1:0] pipe_post_sample_lo;

  input wire [SLOT_W-1:0] rd_slot;
  output wire [CH_STATE_W-1:0] rd_state;
  output wire [GEN_W-1:0] rd_gen;
  output wire rd_commit;
  output wire rd_restart;
  output wire rd_stage_pending;
  output wire rd_held_valid;
  output wire [DUE_W-1:0] rd_held_due_lo;
  output wire [CARR_RATE_W-1:0] rd_held_carr_rate;
  output wire [CODE_RATE_W-1:0] rd_held_code_rate;
  output wire [STATUS_W-1:0] rd_held_status;
  output wire rd_held_stage_valid;
  output wire [SEC_POS_W-1:0] rd_held_pilot_off;
  output wire [SEC_POS_W-1:0] rd_held_data_off;
  output wire [SEC_POS_W-1:0] rd_held_pilot_off_red;
  output wire [SEC_POS_W-1:0] rd_held_data_off_red;
  output wire rd_held_polarity;
  output wire rd_held_wipe;
  output wire rd_held_long;
  output wire [31:0] rd_stg_cfg;
  output wire [TAPS_W-1:0] rd_stg_taps;
  output wire [CARR_RATE_W-1:0] rd_stg_carr_rate;
  output wire [CODE_RATE_W-1:0] rd_stg_code_rate;
  output wire [CODE_FRAC_W-1:0] rd_stg_frac;
  output wire [CARR_START_W-1:0] rd_stg_phase;
  output wire [SAMPLE_COUNT_W-1:0] rd_stg_sample;
  output wire [WARM_W-1:0] rd_stg_warm;
  output wire [SEC_POS_W-1:0] rd_stg_pilot_off_red;
  output wire [SEC_POS_W-1:0] rd_stg_data_off_red;
  output wire [31:0] rd_stg_sec;

  input wire [SLOT_W-1:0] wb_slot;
  output wire [CH_STATE_W-1:0] wb_state;
  output wire wb_stop_pending;
  output wire [DUE_W-1:0] wb_stop_sample_lo;
  output wire wb_held_valid;
  output wire [DUE_W-1:0] wb_held_due_lo;
  output wire [CARR_RATE_W-1:0] wb_held_carr_rate;
  output wire [CODE_RATE_W-1:0] wb_held_code_rate;

  input wire r_valid;
  input wire r_activate;
  input wire r_restart_apply;
  input wire r_commit_apply;
  input wire r_held_apply;
  input wire r_stage_defer;
  input wire r_stage_apply;

  // Secondary offset reduction, one restoring step
  function [SEC_POS_W-1:0] reduce_step;
    input [SEC_POS_W-1:0] value;
    input [SEC_LEN_W-1:0] length;
    input [2:0] shift;
    reg [15:0] scaled;
    begin
      scaled = {8'd0, length} << shift;
      if ({9'd0, value} >= scaled) begin
        reduce_step = value - scaled[SEC_POS_W-1:0];
      end else begin
        reduce_step = value;
      end
    end
  endfunction

  function [SEC_LEN_W-1:0] sec_length;
    input [SEC_LEN_W-1:0] field;
    begin
      sec_length = ((field == 8'd0) || (field > 8'd128)) ? 8'd128 : field;
    end
  endfunction

  // Per-slot registers, flattened for the muxes
  wire [SLOTS_PER_ENGINE*CH_STATE_W-1:0] state_flat;
  wire [SLOTS_PER_ENGINE*GEN_W-1:0] gen_flat;
  wire [SLOTS_PER_ENGINE-1:0] commit_flat;
  wire [SLOTS_PER_ENGINE-1:0] restart_flat;
  wire [SLOTS_PER_ENGINE-1:0] stage_pending_flat;
  wire [SLOTS_PER_ENGINE-1:0] held_valid_flat;
  wire [SLOTS_PER_ENGINE*DUE_W-1:0] held_due_flat;
  wire [SLOTS_PER_ENGINE*UP_W-1:0] held_data_flat;
  wire [SLOTS_PER_ENGINE*2*SEC_POS_W-1:0] held_red_flat;
  wire [SLOTS_PER_ENGINE*32-1:0] stg_cfg_flat;
  wire [SLOTS_PER_ENGINE*TAPS_W-1:0] stg_taps_flat;
  wire [SLOTS_PER_ENGINE*CARR_RATE_W-1:0] stg_carr_flat;
  wire [SLOTS_PER_ENGINE*CODE_RATE_W-1:0] stg_code_flat;
  wire [SLOTS_PER_ENGINE*CODE_FRAC_W-1:0] stg_frac_flat;
  wire [SLOTS_PER_ENGINE*CARR_START_W-1:0] stg_phase_flat;
  wire [SLOTS_PER_ENGINE*SAMPLE_COUNT_W-1:0] stg_sample_flat;
  wire [SLOTS_PER_ENGINE*WARM_W-1:0] stg_warm_flat;
  wire [SLOTS_PER_ENGINE*2*SEC_POS_W-1:0] stg_red_flat;
  wire [SLOTS_PER_ENGINE*32-1:0] stg_sec_flat;
  wire [SLOTS_PER_ENGINE*DUE_W-1:0] dump_lo_flat;

  // Command hold, applied at the next sample latch
  reg hold_valid;
  reg [SLOT_W-1:0] hold_slot;
  reg [CMD_W-1:0] hold_op;
  reg [SEC_POS_W-1:0] hold_pilot_off_red;
  reg [SEC_POS_W-1:0] hold_data_off_red;
  reg [DUE_W-1:0] hold_sample_lo;
  wire hold_apply = eng_latch && hold_valid;

  // Shadow staging buffer of the command in progress
  reg [31:0] shadow_buf[0:SHADOW_WORDS-1];

  // Update intake
  reg intake0_valid;
  reg [UP_W-1:0] intake0_data;
  reg [DUE_W-1:0] intake0_sample;
  reg intake1_valid;
  reg [UP_W-1:0] intake1_data;
  reg [DUE_W-1:0] intake1_due;
  reg intake1_late;
  reg [SEC_POS_W-1:0] intake1_pilot_red;
  reg [SEC_POS_W-1:0] intake1_data_red;
  reg intake2_valid;
  reg [UP_W-1:0] intake2_data;
  reg [DUE_W-1:0] intake2_due;
  reg intake2_late;
  reg [SEC_POS_W-1:0] intake2_pilot_red;
  reg [SEC_POS_W-1:0] intake2_data_red;
  wire intake_write;
  wire intake_drop;
  wire [SEC_POS_W-1:0] intake2_pilot_step;
  wire [SEC_POS_W-1:0] intake2_data_step;

  wire [SLOT_W-1:0] intake0_slot = intake0_data[UP_CHANNEL_LSB+:SLOT_W];
  wire [SLOT_W-1:0] intake1_slot = intake1_data[UP_CHANNEL_LSB+:SLOT_W];
  wire [SLOT_W-1:0] intake2_slot = intake2_data[UP_CHANNEL_LSB+:SLOT_W];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS_PER_ENGINE; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      reg [CH_STATE_W-1:0] state_q;
      reg [GEN_W-1:0] gen_q;
      reg commit_q;
      reg restart_q;
      reg stage_pending_q;
      reg held_valid_q;
      reg [DUE_W-1:0] held_due_q;
      reg [UP_W-1:0] held_data_q;
      reg [2*SEC_POS_W-1:0] held_red_q;
      reg [31:0] stg_cfg_q;
      reg [TAPS_W-1:0] stg_taps_q;
      reg [CARR_RATE_W-1:0] stg_carr_q;
      reg [CODE_RATE_W-1:0] stg_code_q;
      reg [CODE_FRAC_W-1:0] stg_frac_q;
      reg [CARR_START_W-1:0] stg_phase_q;
      reg [SAMPLE_COUNT_W-1:0] stg_sample_q;
      reg [WARM_W-1:0] stg_warm_q;
      reg [2*SEC_POS_W-1:0] stg_red_q;
      reg [31:0] stg_sec_q;
      reg [DUE_W-1:0] dump_lo_q;

      reg [CH_STATE_W-1:0] state_d;
      reg [GEN_W-1:0] gen_d;
      reg commit_d;
      reg restart_d;
      reg stage_pending_d;
      reg held_valid_d;

      wire r_hit = r_valid && (rd_slot == SLOT_ID);
      wire hold_hit = hold_apply && (hold_slot == SLOT_ID);
      wire intake_hit = intake_write && (intake2_slot == SLOT_ID);

      // Next state: pipeline applies first, then the command of the next sample
      always @(*) begin
        state_d = state_q;
        gen_d = gen_q;
        commit_d = commit_q;
        restart_d = restart_q;
        stage_pending_d = stage_pending_q;
        held_valid_d = held_valid_q;

        if (r_hit) begin
          if (r_activate) begin
            state_d = CH_ACTIVE;
          end
          if (r_restart_apply) begin
            gen_d = gen_d + 1'b1;
            restart_d = 1'b0;
            commit_d = 1'b0;
            held_valid_d = 1'b0;
            stage_pending_d = 1'b0;
          end
          if (r_commit_apply) begin
            commit_d = 1'b0;
          end
          if (r_held_apply) begin
            held_valid_d = 1'b0;
          end
          if (r_stage_defer) begin
            stage_pending_d = 1'b1;
          end
          if (r_stage_apply) begin
            stage_pending_d = 1'b0;
          end
        end

        if (hold_hit) begin
          case (hold_op)
            CMD_START: begin
              state_d = CH_ARMED;
              gen_d = gen_d + 1'b1;
              commit_d = 1'b0;
              restart_d = 1'b0;
              held_valid_d = 1'b0;
              stage_pending_d = 1'b0;
            end
            CMD_STOP: begin
              state_d = CH_IDLE;
              gen_d = gen_d + 1'b1;
              commit_d = 1'b0;
              restart_d = 1'b0;
              held_valid_d = 1'b0;
              stage_pending_d = 1'b0;
            end
            CMD_COMMIT: begin
              commit_d = !restart_d;
            end
            CMD_RESTART: begin
              restart_d = 1'b1;
              commit_d  = 1'b0;
            end
            default: begin
            end
          endcase
        end

        if (intake_hit) begin
          held_valid_d = 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= CH_IDLE;
          gen_q <= {GEN_W{1'b0}};
          commit_q <= 1'b0;
          restart_q <= 1'b0;
          stage_pending_q <= 1'b0;
          held_valid_q <= 1'b0;
        end else begin
          state_q <= state_d;
          gen_q <= gen_d;
          commit_q <= commit_d;
          restart_q <= restart_d;
          stage_pending_q <= stage_pending_d;
          held_valid_q <= held_valid_d;
        end
      end

      // Data registers, meaningful only under their flags
      always @(posedge clk) begin
        if (intake_hit) begin
          held_due_q <= intake2_due;
          held_data_q <= intake2_data;
          held_red_q <= {
            reduce_step(
                intake2_data_step, sec_length(stg_sec_q[SEC_DATA_LEN_LSB+:SEC_LEN_W]), 3'd0
            ),
            reduce_step(
                intake2_pilot_step, sec_length(stg_sec_q[SEC_PILOT_LEN_LSB+:SEC_LEN_W]), 3'd0
            )
          };
        end
        if (hold_hit && (hold_op != CMD_STOP)) begin
          stg_cfg_q <= shadow_buf[CTX_CFG];
          stg_taps_q <= {shadow_buf[CTX_TAPS_HI][TAP_OFF_W-1:0], shadow_buf[CTX_TAPS_LO]};
          stg_carr_q <= {
            shadow_buf[CTX_CARR_RATE_HI][CARR_RATE_W-33:0], shadow_buf[CTX_CARR_RATE_LO]
          };
          stg_code_q <= shadow_buf[CTX_CODE_RATE];
          stg_frac_q <= shadow_buf[CTX_START_FRAC];
          stg_phase_q <= shadow_buf[CTX_START_PHASE];
          stg_sample_q <= {shadow_buf[CTX_START_SAMPLE_HI], shadow_buf[CTX_START_SAMPLE_LO]};
          stg_warm_q <= shadow_buf[CTX_WARM][WARM_W-1:0];
          stg_red_q <= {hold_data_off_red, hold_pilot_off_red};
        end
        if (hold_hit && (hold_op == CMD_START)) begin
          stg_sec_q <= shadow_buf[CTX_SEC];
        end
        if (pipe_post_valid && (pipe_post_slot == SLOT_ID)) begin
          dump_lo_q <= pipe_post_sample_lo;
        end
      end

      assign state_flat[CH_STATE_W*slot+:CH_STATE_W] = state_q;
      assign gen_flat[GEN_W*slot+:GEN_W] = gen_q;
      assign commit_flat[slot] = commit_q;
      assign restart_flat[slot] = restart_q;
      assign stage_pending_flat[slot] = stage_pending_q;
      assign held_valid_flat[slot] = held_valid_q;
      assign held_due_flat[DUE_W*slot+:DUE_W] = held_due_q;
      assign held_data_flat[UP_W*slot+:UP_W] = held_data_q;
      assign held_red_flat[2*SEC_POS_W*slot+:2*SEC_POS_W] = held_red_q;
      assign stg_cfg_flat[32*slot+:32] = stg_cfg_q;
      assign stg_taps_flat[TAPS_W*slot+:TAPS_W] = stg_taps_q;
      assign stg_carr_flat[CARR_RATE_W*slot+:CARR_RATE_W] = stg_carr_q;
      assign stg_code_flat[CODE_RATE_W*slot+:CODE_RATE_W] = stg_code_q;
      assign stg_frac_flat[CODE_FRAC_W*slot+:CODE_FRAC_W] = stg_frac_q;
      assign stg_phase_flat[CARR_START_W*slot+:CARR_START_W] = stg_phase_q;
      assign stg_sample_flat[SAMPLE_COUNT_W*slot+:SAMPLE_COUNT_W] = stg_sample_q;
      assign stg_warm_flat[WARM_W*slot+:WARM_W] = stg_warm_q;
      assign stg_red_flat[2*SEC_POS_W*slot+:2*SEC_POS_W] = stg_red_q;
      assign stg_sec_flat[32*slot+:32] = stg_sec_q;
      assign dump_lo_flat[DUE_W*slot+:DUE_W] = dump_lo_q;
    end
  endgenerate

  // Pipeline read port
  assign rd_state = state_flat[CH_STATE_W*rd_slot+:CH_STATE_W];
  assign rd_gen = gen_flat[GEN_W*rd_slot+:GEN_W];
  assign rd_commit = commit_flat[rd_slot];
  assign rd_restart = restart_flat[rd_slot];
  assign rd_stage_pending = stage_pending_flat[rd_slot];
  assign rd_held_valid = held_valid_flat[rd_slot];
  assign rd_held_due_lo = held_due_flat[DUE_W*rd_slot+:DUE_W];

  wire [UP_W-1:0] rd_held_data = held_data_flat[UP_W*rd_slot+:UP_W];
  wire [2*SEC_POS_W-1:0] rd_held_red = held_red_flat[2*SEC_POS_W*rd_slot+:2*SEC_POS_W];
  wire [2*SEC_POS_W-1:0] rd_stg_red = stg_red_flat[2*SEC_POS_W*rd_slot+:2*SEC_POS_W];

  assign rd_held_carr_rate = rd_held_data[UP_CARR_RATE_LSB+:CARR_RATE_W];
  assign rd_held_code_rate = rd_held_data[UP_CODE_RATE_LSB+:CODE_RATE_W];
  assign rd_held_status = rd_held_data[UP_STATUS_LSB+:STATUS_W];
  assign rd_held_stage_valid = rd_held_data[UP_STAGE_VALID];
  assign rd_held_pilot_off = rd_held_data[UP_PILOT_OFF_LSB+:SEC_POS_W];
  assign rd_held_data_off = rd_held_data[UP_DATA_OFF_LSB+:SEC_POS_W];
  assign rd_held_polarity = rd_held_data[UP_POLARITY];
  assign rd_held_wipe = rd_held_data[UP_WIPE];
  assign rd_held_long = rd_held_data[UP_LONG];
  assign rd_held_pilot_off_red = rd_held_red[0+:SEC_POS_W];
  assign rd_held_data_off_red = rd_held_red[SEC_POS_W+:SEC_POS_W];

  assign rd_stg_cfg = stg_cfg_flat[32*rd_slot+:32];
  assign rd_stg_taps = stg_taps_flat[TAPS_W*rd_slot+:TAPS_W];
  assign rd_stg_carr_rate = stg_carr_flat[CARR_RATE_W*rd_slot+:CARR_RATE_W];
  assign rd_stg_code_rate = stg_code_flat[CODE_RATE_W*rd_slot+:CODE_RATE_W];
  assign rd_stg_frac = stg_frac_flat[CODE_FRAC_W*rd_slot+:CODE_FRAC_W];
  assign rd_stg_phase = stg_phase_flat[CARR_START_W*rd_slot+:CARR_START_W];
  assign rd_stg_sample = stg_sample_flat[SAMPLE_COUNT_W*rd_slot+:SAMPLE_COUNT_W];
  assign rd_stg_warm = stg_warm_flat[WARM_W*rd_slot+:WARM_W];
  assign rd_stg_pilot_off_red = rd_stg_red[0+:SEC_POS_W];
  assign rd_stg_data_off_red = rd_stg_red[SEC_POS_W+:SEC_POS_W];
  assign rd_stg_sec = stg_sec_flat[32*rd_slot+:32];

  // Write-back port: a dump whose sample finds the channel stopped is not posted,
  // and an update applying on the dump sample shows its rates in the record

  assign wb_state = state_flat[CH_STATE_W*wb_slot+:CH_STATE_W];
  assign wb_stop_pending = hold_valid && (hold_slot == wb_slot) && (hold_op == CMD_STOP);
  assign wb_stop_sample_lo = hold_sample_lo;
  assign wb_held_valid = held_valid_flat[wb_slot];
  assign wb_held_due_lo = held_due_flat[DUE_W*wb_slot+:DUE_W];
  assign wb_held_carr_rate = held_data_flat[UP_W*wb_slot+UP_CARR_RATE_LSB+:CARR_RATE_W];
  assign wb_held_code_rate = held_data_flat[UP_W*wb_slot+UP_CODE_RATE_LSB+:CODE_RATE_W];

  // Update intake stage 0: register and pick our channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake0_valid <= 1'b0;
    end else begin
      intake0_valid <= upd_valid && (upd_data[UP_CHANNEL_LSB+SLOT_W+:ENGINE_W] == ENGINE_ID);
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      intake0_data   <= upd_data;
      intake0_sample <= tb_sample_lo;
    end
  end

  // Stage 1: lateness against the last pilot dump, first reduction steps
  wire [SEC_LEN_W-1:0] intake0_len_p = sec_length(
      stg_sec_flat[32*intake0_slot+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] intake0_len_d = sec_length(
      stg_sec_flat[32*intake0_slot+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );
  wire [DUE_W-1:0] intake0_dump_lo = dump_lo_flat[DUE_W*intake0_slot+:DUE_W];
  wire [DUE_W-1:0] intake0_age = intake0_sample - intake0_dump_lo;
  wire intake0_late = (intake0_age >= UPDATE_DELAY[DUE_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake1_valid <= 1'b0;
      intake2_valid <= 1'b0;
    end else begin
      intake1_valid <= intake0_valid;
      intake2_valid <= intake1_valid;
    end
  end

  always @(posedge clk) begin
    intake1_data <= intake0_data;
    intake1_late <= intake0_late;
    intake1_due <= intake0_late ? intake0_sample + 1'b1 : intake0_dump_lo + UPDATE_DELAY[DUE_W-1:0];
    intake1_pilot_red <= reduce_step(
        reduce_step(
            intake0_data[UP_PILOT_OFF_LSB+:SEC_POS_W], intake0_len_p, 3'd6
        ),
        intake0_len_p,
        3'd5
    );
    intake1_data_red <= reduce_step(
        reduce_step(
            intake0_data[UP_DATA_OFF_LSB+:SEC_POS_W], intake0_len_d, 3'd6
        ),
        intake0_len_d,
        3'd5
    );
  end

  // Stage 2: middle reduction steps
  wire [SEC_LEN_W-1:0] intake1_len_p = sec_length(
      stg_sec_flat[32*intake1_slot+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] intake1_len_d = sec_length(
      stg_sec_flat[32*intake1_slot+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );

  always @(posedge clk) begin
    intake2_data <= intake1_data;
    intake2_late <= intake1_late;
    intake2_due <= intake1_due;
    intake2_pilot_red <= reduce_step(
        reduce_step(
            reduce_step(intake1_pilot_red, intake1_len_p, 3'd4), intake1_len_p, 3'd3
        ),
        intake1_len_p,
        2
    );
    intake2_data_red <= reduce_step(
        reduce_step(
            reduce_step(intake1_data_red, intake1_len_d, 3'd4), intake1_len_d, 3'd3
        ),
        intake1_len_d,
        2
    );
  end

  // Stage 3: last step (in the slot register), generation check and write.
  // An update that meets a generation change of its slot in the same cycle is stale.
  wire [SEC_LEN_W-1:0] intake2_len_p = sec_length(
      stg_sec_flat[32*intake2_slot+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] intake2_len_d = sec_length(
      stg_sec_flat[32*intake2_slot+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );
  assign intake2_pilot_step = reduce_step(intake2_pilot_red, intake2_len_p, 3'd1);
  assign intake2_data_step  = reduce_step(intake2_data_red, intake2_len_d, 3'd1);
  wire intake2_gen_ok = (intake2_data[UP_GEN_LSB+:GEN_W] == gen_flat[GEN_W*intake2_slot+:GEN_W]);
  wire intake2_active = (state_flat[CH_STATE_W*intake2_slot+:CH_STATE_W] == CH_ACTIVE);
  wire intake2_gen_move = (r_valid && r_restart_apply && (rd_slot == intake2_slot)) ||
      (hold_apply && (hold_slot == intake2_slot) &&
       ((hold_op == CMD_START) || (hold_op == CMD_STOP)));
  assign intake_drop  = intake2_valid && !(intake2_gen_ok && intake2_active && !intake2_gen_move);
  assign intake_write = intake2_valid && !intake_drop;

  // Stale events: dropped at the intake, or held and then overtaken by a restart.
  // Both can happen in one cycle, so they drain through a small backlog.
  wire restart_drop = r_valid && r_restart_apply && held_valid_flat[rd_slot];
  reg [2:0] stale_backlog;
  wire [2:0] stale_total = stale_backlog + {2'b00, intake_drop} + {2'b00, restart_drop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_late <= 1'b0;
      eng_stale <= 1'b0;
      stale_backlog <= 3'd0;
    end else begin
      eng_late <= intake_write && intake2_late;
      eng_stale <= (stale_total != 3'd0);
      stale_backlog <= (stale_total != 3'd0) ? stale_total - 1'b1 : 3'd0;
    end
  end

  // Host view of a slot, with a decided command not yet applied
  function [CH_STATE_W+GEN_W+1:0] host_view;
    input [CH_STATE_W-1:0] view_state_in;
    input [GEN_W-1:0] view_gen_in;
    input view_commit_in;
    input view_restart_in;
    input view_hold;
    input [CMD_W-1:0] view_op;
    reg [CH_STATE_W-1:0] view_state;
    reg [GEN_W-1:0] view_gen;
    reg view_commit;
    reg view_restart;
    begin
      view_state = view_state_in;
      view_gen = view_gen_in;
      view_commit = view_commit_in;
      view_restart = view_restart_in;
      if (view_hold) begin
        case (view_op)
          CMD_START: begin
            view_state = CH_ARMED;
            view_gen = view_gen + 1'b1;
            view_commit = 1'b0;
            view_restart = 1'b0;
          end
          CMD_STOP: begin
            view_state = CH_IDLE;
            view_gen = view_gen + 1'b1;
            view_commit = 1'b0;
            view_restart = 1'b0;
          end
          CMD_COMMIT: begin
            view_commit = !view_restart;
          end
          CMD_RESTART: begin
            view_restart = 1'b1;
            view_commit  = 1'b0;
          end
          default: begin
          end
        endcase
      end
      host_view = {view_restart, view_commit, view_gen, view_state};
    end
  endfunction

  // Shadow RAM, 32 words per slot, words 0 to 23 used
  reg shadow_en;
  reg shadow_we;
  reg [SLOT_W+CTX_WORD_W-1:0] shadow_addr;
  reg [31:0] shadow_wdata;
  wire [31:0] shadow_rdata;

  jnd_ram_sp #(
      .WIDTH(32),
      .DEPTH(SLOTS_PER_ENGINE * CTX_WORDS)
  ) u_shadow (
      .clk      (clk),
      .ram_en   (shadow_en),
      .ram_we   (shadow_we),
      .ram_addr (shadow_addr),
      .ram_wdata(shadow_wdata),
      .ram_rdata(shadow_rdata)
  );

  // Host accesses
  wire wr_hit = ctx_wr_valid && (ctx_wr_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire rd_hit = ctx_rd_valid && (ctx_rd_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire [SLOT_W-1:0] wr_slot = ctx_wr_ch[SLOT_W-1:0];
  wire [SLOT_W-1:0] view_slot = ctx_rd_ch[SLOT_W-1:0];
  wire [CH_STATE_W+GEN_W+1:0] wr_view = host_view(
      state_flat[CH_STATE_W*wr_slot+:CH_STATE_W],
      gen_flat[GEN_W*wr_slot+:GEN_W],
      commit_flat[wr_slot],
      restart_flat[wr_slot],
      hold_valid && (hold_slot == wr_slot),
      hold_op
  );
  wire [CH_STATE_W+GEN_W+1:0] rd_view = host_view(
      state_flat[CH_STATE_W*view_slot+:CH_STATE_W],
      gen_flat[GEN_W*view_slot+:GEN_W],
      commit_flat[view_slot],
      restart_flat[view_slot],
      hold_valid && (hold_slot == view_slot),
      hold_op
  );
  wire wr_pending = wr_view[CH_STATE_W+GEN_W] || wr_view[CH_STATE_W+GEN_W+1];
  wire wr_shadow_word = (ctx_wr_word <= CTX_RESTART_LAST[CTX_WORD_W-1:0]);
  wire wr_accept = wr_hit && wr_shadow_word && !wr_pending;

  reg rd_word_shadow;
  reg [31:0] rd_status_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_ctx_wr_done <= 1'b0;
      eng_ctx_wr_refused <= 1'b0;
      eng_ctx_rd_done <= 1'b0;
    end else begin
      eng_ctx_wr_done <= wr_hit;
      eng_ctx_wr_refused <= wr_hit && !wr_accept;
      eng_ctx_rd_done <= rd_hit;
    end
  end

  always @(posedge clk) begin
    if (rd_hit) begin
      rd_word_shadow <= (ctx_rd_word <= CTX_RESTART_LAST[CTX_WORD_W-1:0]);
      case (ctx_rd_word)
        CTX_STATE[CTX_WORD_W-1:0]: begin
          rd_status_word <= {
            16'd0,
            rd_view[CH_STATE_W+:GEN_W],
            3'd0,
            1'b0,
            rd_view[CH_STATE_W+GEN_W+1],
            rd_view[CH_STATE_W+GEN_W],
            rd_view[0+:CH_STATE_W]
          };
        end
        CTX_LAST_DUMP[CTX_WORD_W-1:0]: begin
          rd_status_word <= {23'd0, pipe_last_dump_flat[9*ctx_rd_ch[SLOT_W-1:0]+:9]};
        end
        CTX_STATUS[CTX_WORD_W-1:0]: begin
          rd_status_word <= {16'd0, pipe_status_flat[STATUS_W*ctx_rd_ch[SLOT_W-1:0]+:STATUS_W]};
        end
        default: begin
          rd_status_word <= 32'd0;
        end
      endcase
    end
  end

  assign eng_ctx_rd_data = !eng_ctx_rd_done ? 32'd0 : rd_word_shadow ? shadow_rdata : rd_status_word;

  // Command sequencer
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_WAIT_HOLD = 3'd1;
  localparam [2:0] CS_READ = 3'd2;
  localparam [2:0] CS_REDUCE = 3'd3;
  localparam [2:0] CS_WAIT_PHASE = 3'd4;
  localparam [2:0] CS_CHECK = 3'd5;
  localparam [2:0] CS_DECIDE = 3'd6;

  reg [2:0] cmd_state;
  reg [SLOT_W-1:0] cmd_slot;
  reg [CMD_W-1:0] cmd_kind;
  reg [CTX_WORD_W-1:0] cmd_word;
  reg cmd_read_pending;
  reg [CTX_WORD_W-1:0] cmd_read_word;
  reg [2:0] cmd_step;
  reg [SEC_POS_W-1:0] cmd_pilot_red;
  reg [SEC_POS_W-1:0] cmd_data_red;
  reg cmd_valid_q;
  reg [32:0] cmd_lead_low;
  reg cmd_high_negative;
  reg cmd_high_zero;
  reg cmd_high_borrow_negative;
  reg cmd_high_borrow_zero;
  reg [31:0] cmd_start_high_m1;
  reg [SAMPLE_COUNT_W-1:0] cmd_sample;
  reg [DUE_W-1:0] cmd_next_sample_lo;
  reg [CH_STATE_W-1:0] cmd_ch_state;

  wire cmd_hit = cmd_valid && !cmd_valid_q && (cmd_ch[CHANNEL_W-1:SLOT_W] == ENGINE_ID);
  wire cmd_needs_shadow = (cmd_kind == CMD_START) || (cmd_kind == CMD_COMMIT) ||
      (cmd_kind == CMD_RESTART);

  // Offsets reduce against the new code's lengths at a start, else the loaded ones
  wire [SEC_LEN_W-1:0] cmd_len_p = sec_length(
      (cmd_kind == CMD_START) ? shadow_buf[CTX_SEC][SEC_PILOT_LEN_LSB+:SEC_LEN_W] :
      stg_sec_flat[32*cmd_slot+SEC_PILOT_LEN_LSB+:SEC_LEN_W]
  );
  wire [SEC_LEN_W-1:0] cmd_len_d = sec_length(
      (cmd_kind == CMD_START) ? shadow_buf[CTX_SEC][SEC_DATA_LEN_LSB+:SEC_LEN_W] :
      stg_sec_flat[32*cmd_slot+SEC_DATA_LEN_LSB+:SEC_LEN_W]
  );

  wire [CH_STATE_W-1:0] cmd_raw_state = state_flat[CH_STATE_W*cmd_slot+:CH_STATE_W];
  wire cmd_starts_now = (cmd_raw_state == CH_ARMED) &&
      (stg_sample_flat[SAMPLE_COUNT_W*cmd_slot+:SAMPLE_COUNT_W] == cmd_sample);

  // Start lead: START_SAMPLE - m over two cycles, low half in the check cycle
  wire [SAMPLE_COUNT_W-1:0] cmd_start_sample = {
    shadow_buf[CTX_START_SAMPLE_HI], shadow_buf[CTX_START_SAMPLE_LO]
  };
  wire cmd_inside_lead = cmd_lead_low[32] ?
      (cmd_high_borrow_negative ||
       (cmd_high_borrow_zero && (cmd_lead_low[31:0] < START_LEAD[31:0]))) :
      (cmd_high_negative || (cmd_high_zero && (cmd_lead_low[31:0] < START_LEAD[31:0])));

  reg cmd_refuse;

  always @(*) begin
    case (cmd_kind)
      CMD_START: begin
        cmd_refuse = (cmd_ch_state != CH_IDLE) || cmd_inside_lead;
      end
      CMD_STOP: cmd_refuse = (cmd_ch_state == CH_IDLE);
      CMD_COMMIT: cmd_refuse = (cmd_ch_state != CH_ACTIVE);
      CMD_RESTART: cmd_refuse = (cmd_ch_state != CH_ACTIVE);
      default: cmd_refuse = 1'b1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CS_IDLE;
      cmd_valid_q <= 1'b0;
      cmd_read_pending <= 1'b0;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid;
      eng_cmd_done <= 1'b0;
      eng_cmd_refused <= 1'b0;
      cmd_read_pending <= 1'b0;
      if (hold_apply) begin
        hold_valid <= 1'b0;
      end

      case (cmd_state)
        CS_IDLE: begin
          if (cmd_hit) begin
            cmd_state <= CS_WAIT_HOLD;
          end
        end
        CS_WAIT_HOLD: begin
          if (!hold_valid) begin
            cmd_state <= cmd_needs_shadow ? CS_READ : CS_WAIT_PHASE;
          end
        end
        CS_READ: begin
          cmd_read_pending <= 1'b1;
          if (cmd_word == CTX_RESTART_LAST[CTX_WORD_W-1:0]) begin
            cmd_state <= CS_REDUCE;
          end
        end
        CS_REDUCE: begin
          if (cmd_step == 3'd0) begin
            cmd_state <= CS_WAIT_PHASE;
          end
        end
        CS_WAIT_PHASE: begin
          if (eng_phase == 3'd3) begin
            cmd_state <= CS_CHECK;
          end
        end
        CS_CHECK: begin
          cmd_state <= CS_DECIDE;
        end
        default: begin
          eng_cmd_done <= 1'b1;
          eng_cmd_refused <= cmd_refuse;
          if (!cmd_refuse) begin
            hold_valid <= 1'b1;
          end
          cmd_state <= CS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (cmd_state)
      CS_IDLE: begin
        if (cmd_hit) begin
          cmd_slot <= cmd_ch[SLOT_W-1:0];
          cmd_kind <= cmd_op;
          cmd_word <= {CTX_WORD_W{1'b0}};
        end
      end
      CS_READ: begin
        cmd_word <= cmd_word + 1'b1;
        cmd_read_word <= cmd_word;
        cmd_step <= 3'd7;
        cmd_pilot_red <= 7'd0;
        cmd_data_red <= 7'd0;
      end
      CS_REDUCE: begin
        if (cmd_step == 3'd7) begin
          cmd_pilot_red <= 7'd0;
          cmd_data_red  <= 7'd0;
        end else if (cmd_step == 3'd6) begin
          cmd_pilot_red <= reduce_step(
              shadow_buf[CTX_WARM][WARM_PILOT_OFF_LSB+:SEC_POS_W], cmd_len_p, 3'd6
          );
          cmd_data_red <= reduce_step(
              shadow_buf[CTX_WARM][WARM_DATA_OFF_LSB+:SEC_POS_W], cmd_len_d, 3'd6
          );
        end else begin
          cmd_pilot_red <= reduce_step(cmd_pilot_red, cmd_len_p, cmd_step);
          cmd_data_red  <= reduce_step(cmd_data_red, cmd_len_d, cmd_step);
        end
        cmd_step <= cmd_step - 1'b1;
      end
      CS_WAIT_PHASE: begin
        // Synthesis merges the engines' equal sample counts into one register,
        // so we take a local copy for the check. It only changes at the latch.
        cmd_sample <= proc_sample;
        // A borrow from the low half leaves the high half zero when START_HI is m_HI + 1
        cmd_start_high_m1 <= cmd_start_sample[63:32] - 32'd1;
      end
      CS_CHECK: begin
        // Both halves in the check cycle, the high one for either borrow
        cmd_lead_low <= {1'b0, cmd_start_sample[31:0]} - {1'b0, cmd_sample[31:0]};
        cmd_high_negative <= (cmd_start_sample[63:32] < cmd_sample[63:32]);
        cmd_high_zero <= (cmd_start_sample[63:32] == cmd_sample[63:32]);
        cmd_high_borrow_negative <= (cmd_start_sample[63:32] <= cmd_sample[63:32]);
        cmd_high_borrow_zero <= (cmd_start_high_m1 == cmd_sample[63:32]);
        cmd_next_sample_lo <= cmd_sample[DUE_W-1:0] + 1'b1;
        cmd_ch_state <= cmd_starts_now ? CH_ACTIVE : cmd_raw_state;
      end
      CS_DECIDE: begin
        if (!cmd_refuse) begin
          hold_slot <= cmd_slot;
          hold_op <= cmd_kind;
          hold_pilot_off_red <= cmd_pilot_red;
          hold_data_off_red <= cmd_data_red;
          hold_sample_lo <= cmd_next_sample_lo;
        end
      end
      default: begin
      end
    endcase
    if (cmd_read_pending) begin
      shadow_buf[cmd_read_word] <= shadow_rdata;
    end
  end

  // Shadow port: host accesses, or the sequencer's reads
  always @(*) begin
    shadow_en = 1'b0;
    shadow_we = 1'b0;
    shadow_addr = {cmd_slot, cmd_word};
    shadow_wdata = ctx_wr_data;
    if (wr_accept) begin
      shadow_en   = 1'b1;
      shadow_we   = 1'b1;
      shadow_addr = {ctx_wr_ch[SLOT_W-1:0], ctx_wr_word};
    end else if (rd_hit) begin
      shadow_en   = 1'b1;
      shadow_addr = {ctx_rd_ch[SLOT_W-1:0], ctx_rd_word};
    end else if (cmd_state == CS_READ) begin
      shadow_en = 1'b1;
    end
  end

  // Code definition to the code generator at a start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cg_load_valid <= 1'b0;
    end else begin
      cg_load_valid <= hold_apply && (hold_op == CMD_START);
    end
  end

  always @(posedge clk) begin
    if (hold_apply) begin
      cg_load_slot <= hold_slot;
    end
  end

  assign cg_load_cfg = shadow_buf[CTX_CFG];
  assign cg_load_code_len = shadow_buf[CTX_CODE_LEN][CHIP_W-1:0];
  assign cg_load_pilot_a_taps = shadow_buf[CTX_PILOT_A_TAPS][LFSR_W-1:0];
  assign cg_load_pilot_b_taps = shadow_buf[CTX_PILOT_B_TAPS][LFSR_W-1:0];
  assign cg_load_pilot_a_init = shadow_buf[CTX_PILOT_A_INIT][LFSR_W-1:0];
  assign cg_load_pilot_b_init = shadow_buf[CTX_PILOT_B_INIT][LFSR_W-1:0];
  assign cg_load_pilot_gen = shadow_buf[CTX_PILOT_GEN];
  assign cg_load_data_a_taps = shadow_buf[CTX_DATA_A_TAPS][LFSR_W-1:0];
  assign cg_load_data_b_taps = shadow_buf[CTX_DATA_B_TAPS][LFSR_W-1:0];
  assign cg_load_data_a_init = shadow_buf[CTX_DATA_A_INIT][LFSR_W-1:0];
  assign cg_load_data_b_init = shadow_buf[CTX_DATA_B_INIT][LFSR_W-1:0];
  assign cg_load_data_gen = shadow_buf[CTX_DATA_GEN];
  assign cg_load_sec = shadow_buf[CTX_SEC];
  assign cg_load_a_short = shadow_buf[CTX_A_SHORT];

endmodule
