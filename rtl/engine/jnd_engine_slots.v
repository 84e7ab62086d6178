// Per-slot control registers of an engine: channel state, generation, pending
// commit, restart and stage change, the held loop update and the staged context.
// A decided command changes them at the sample latch, a completed update intake
// fills the held update, and stage 0 clears the flags of what it applied. The
// slot pipeline reads them in stage 0 and again in stage 6.
module jnd_engine_slots (
    clk,
    rst_n,
    eng_latch,
    eng_latch_sample,
    eng_proc_sample_lo,
    eng_valid_s0,
    eng_slot_s0,
    eng_activate_s0,
    eng_restart_apply_s0,
    eng_commit_apply_s0,
    eng_held_apply_s0,
    eng_stage_defer_s0,
    eng_stage_apply_s0,
    eng_hold_valid,
    eng_hold_apply,
    eng_hold_slot,
    eng_hold_op,
    eng_hold_pilot_red,
    eng_hold_data_red,
    eng_hold_sample_lo,
    eng_shadow_cfg,
    eng_shadow_taps,
    eng_shadow_carr_rate,
    eng_shadow_code_rate,
    eng_shadow_frac,
    eng_shadow_phase,
    eng_shadow_sample,
    eng_shadow_warm,
    eng_shadow_sec,
    eng_intake_write,
    eng_intake_slot_s2,
    eng_intake_data_s2,
    eng_intake_due_s2,
    eng_intake_pilot_step_s2,
    eng_intake_data_step_s2,
    eng_post_hot,
    eng_post_sample_lo,
    eng_state_flat,
    eng_gen_flat,
    eng_commit_flat,
    eng_restart_flat,
    eng_held_valid_flat,
    eng_staged_sample_flat,
    eng_staged_sec_flat,
    eng_dump_lo_flat,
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
    eng_held_status_s6
);

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;

  input wire clk;
  input wire rst_n;
  input wire eng_latch;
  input wire [SAMPLE_COUNT_W-1:0] eng_latch_sample;
  input wire [DUE_W-1:0] eng_proc_sample_lo;
  input wire eng_valid_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire eng_activate_s0;
  input wire eng_restart_apply_s0;
  input wire eng_commit_apply_s0;
  input wire eng_held_apply_s0;
  input wire eng_stage_defer_s0;
  input wire eng_stage_apply_s0;
  input wire eng_hold_valid;
  input wire eng_hold_apply;
  input wire [SLOT_W-1:0] eng_hold_slot;
  input wire [CMD_W-1:0] eng_hold_op;
  input wire [SEC_POS_W-1:0] eng_hold_pilot_red;
  input wire [SEC_POS_W-1:0] eng_hold_data_red;
  input wire [DUE_W-1:0] eng_hold_sample_lo;
  input wire [31:0] eng_shadow_cfg;
  input wire [TAPS_W-1:0] eng_shadow_taps;
  input wire [CARR_RATE_W-1:0] eng_shadow_carr_rate;
  input wire [CODE_RATE_W-1:0] eng_shadow_code_rate;
  input wire [CODE_FRAC_W-1:0] eng_shadow_frac;
  input wire [CARR_START_W-1:0] eng_shadow_phase;
  input wire [SAMPLE_COUNT_W-1:0] eng_shadow_sample;
  input wire [WARM_W-1:0] eng_shadow_warm;
  input wire [31:0] eng_shadow_sec;
  input wire eng_intake_write;
  input wire [SLOT_W-1:0] eng_intake_slot_s2;
  input wire [UP_W-1:0] eng_intake_data_s2;
  input wire [DUE_W-1:0] eng_intake_due_s2;
  input wire [SEC_POS_W-1:0] eng_intake_pilot_step_s2;
  input wire [SEC_POS_W-1:0] eng_intake_data_step_s2;
  input wire [SLOTS_PER_ENGINE-1:0] eng_post_hot;
  input wire [DUE_W-1:0] eng_post_sample_lo;
  output wire [SLOTS_PER_ENGINE*CH_STATE_W-1:0] eng_state_flat;
  output wire [SLOTS_PER_ENGINE*GEN_W-1:0] eng_gen_flat;
  output wire [SLOTS_PER_ENGINE-1:0] eng_commit_flat;
  output wire [SLOTS_PER_ENGINE-1:0] eng_restart_flat;
  output wire [SLOTS_PER_ENGINE-1:0] eng_held_valid_flat;
  output wire [SLOTS_PER_ENGINE*SAMPLE_COUNT_W-1:0] eng_staged_sample_flat;
  output wire [SLOTS_PER_ENGINE*32-1:0] eng_staged_sec_flat;
  output wire [SLOTS_PER_ENGINE*DUE_W-1:0] eng_dump_lo_flat;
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
  wire [SLOTS_PER_ENGINE-1:0] eng_start_due_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_held_ready_flat;
  wire [SLOTS_PER_ENGINE-1:0] eng_stage_pending_flat;
  wire [SLOTS_PER_ENGINE*DUE_W-1:0] eng_held_due_flat;
  wire [SLOTS_PER_ENGINE*UP_W-1:0] eng_held_data_flat;
  wire [SLOTS_PER_ENGINE*2*SEC_POS_W-1:0] eng_held_red_flat;
  wire [SLOTS_PER_ENGINE*32-1:0] eng_staged_cfg_flat;
  wire [SLOTS_PER_ENGINE*TAPS_W-1:0] eng_staged_taps_flat;
  wire [SLOTS_PER_ENGINE*CARR_RATE_W-1:0] eng_staged_carr_flat;
  wire [SLOTS_PER_ENGINE*CODE_RATE_W-1:0] eng_staged_code_flat;
  wire [SLOTS_PER_ENGINE*CODE_FRAC_W-1:0] eng_staged_frac_flat;
  wire [SLOTS_PER_ENGINE*CARR_START_W-1:0] eng_staged_phase_flat;
  wire [SLOTS_PER_ENGINE*WARM_W-1:0] eng_staged_warm_flat;
  wire [SLOTS_PER_ENGINE*2*SEC_POS_W-1:0] eng_staged_red_flat;

  // Samples for the compares of the next stage 0
  wire [DUE_W-1:0] eng_sample_lo_next = eng_latch ? eng_latch_sample[DUE_W-1:0] :
      eng_proc_sample_lo;
  wire eng_shadow_sample_due = (eng_shadow_sample == eng_latch_sample);

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS_PER_ENGINE; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT_ID = slot;

      reg [CH_STATE_W-1:0] eng_state_q;
      reg [GEN_W-1:0] eng_gen_q;
      reg eng_commit_q;
      reg eng_restart_q;
      reg eng_stage_pending_q;
      reg eng_held_valid_q;
      reg [DUE_W-1:0] eng_held_due_q;
      reg [UP_W-1:0] eng_held_data_q;
      reg [2*SEC_POS_W-1:0] eng_held_red_q;
      reg [31:0] eng_staged_cfg_q;
      reg [TAPS_W-1:0] eng_staged_taps_q;
      reg [CARR_RATE_W-1:0] eng_staged_carr_q;
      reg [CODE_RATE_W-1:0] eng_staged_code_q;
      reg [CODE_FRAC_W-1:0] eng_staged_frac_q;
      reg [CARR_START_W-1:0] eng_staged_phase_q;
      reg [SAMPLE_COUNT_W-1:0] eng_staged_sample_q;
      reg [WARM_W-1:0] eng_staged_warm_q;
      reg [2*SEC_POS_W-1:0] eng_staged_red_q;
      reg [31:0] eng_staged_sec_q;
      reg [DUE_W-1:0] eng_dump_lo_q;
      reg eng_start_due_q;
      reg eng_held_ready_q;

      reg [CH_STATE_W-1:0] eng_state_d;
      reg [GEN_W-1:0] eng_gen_d;
      reg eng_commit_d;
      reg eng_restart_d;
      reg eng_stage_pending_d;
      reg eng_held_valid_d;

      wire eng_read_hit = eng_valid_s0 && (eng_slot_s0 == SLOT_ID);
      wire eng_hold_hit = eng_hold_apply && (eng_hold_slot == SLOT_ID);
      wire eng_intake_hit = eng_intake_write && (eng_intake_slot_s2 == SLOT_ID);

      // Next state: pipeline applies first, then the command of the next sample
      always @(*) begin
        eng_state_d = eng_state_q;
        eng_gen_d = eng_gen_q;
        eng_commit_d = eng_commit_q;
        eng_restart_d = eng_restart_q;
        eng_stage_pending_d = eng_stage_pending_q;
        eng_held_valid_d = eng_held_valid_q;

        if (eng_read_hit) begin
          if (eng_activate_s0) begin
            eng_state_d = CH_ACTIVE;
          end
          if (eng_restart_apply_s0) begin
            eng_gen_d = eng_gen_d + 1'b1;
            eng_restart_d = 1'b0;
            eng_commit_d = 1'b0;
            eng_held_valid_d = 1'b0;
            eng_stage_pending_d = 1'b0;
          end
          if (eng_commit_apply_s0) begin
            eng_commit_d = 1'b0;
          end
          if (eng_held_apply_s0) begin
            eng_held_valid_d = 1'b0;
          end
          if (eng_stage_defer_s0) begin
            eng_stage_pending_d = 1'b1;
          end
          if (eng_stage_apply_s0) begin
            eng_stage_pending_d = 1'b0;
          end
        end

        if (eng_hold_hit) begin
          case (eng_hold_op)
            CMD_START: begin
              eng_state_d = CH_ARMED;
              eng_gen_d = eng_gen_d + 1'b1;
              eng_commit_d = 1'b0;
              eng_restart_d = 1'b0;
              eng_held_valid_d = 1'b0;
              eng_stage_pending_d = 1'b0;
            end
            CMD_STOP: begin
              eng_state_d = CH_IDLE;
              eng_gen_d = eng_gen_d + 1'b1;
              eng_commit_d = 1'b0;
              eng_restart_d = 1'b0;
              eng_held_valid_d = 1'b0;
              eng_stage_pending_d = 1'b0;
            end
            CMD_COMMIT: begin
              eng_commit_d = !eng_restart_d;
            end
            CMD_RESTART: begin
              eng_restart_d = 1'b1;
              eng_commit_d  = 1'b0;
            end
            default: begin
            end
          endcase
        end

        if (eng_intake_hit) begin
          eng_held_valid_d = 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_state_q <= CH_IDLE;
          eng_gen_q <= {GEN_W{1'b0}};
          eng_commit_q <= 1'b0;
          eng_restart_q <= 1'b0;
          eng_stage_pending_q <= 1'b0;
          eng_held_valid_q <= 1'b0;
        end else begin
          eng_state_q <= eng_state_d;
          eng_gen_q <= eng_gen_d;
          eng_commit_q <= eng_commit_d;
          eng_restart_q <= eng_restart_d;
          eng_stage_pending_q <= eng_stage_pending_d;
          eng_held_valid_q <= eng_held_valid_d;
        end
      end

      // Stage 0 compares, made a cycle ahead on the values that stage 0
      // will see. The staged sample and the processed sample change only at
      // the latch, and the due sample of a held update with the intake.
      wire eng_staged_write = eng_hold_hit && (eng_hold_op != CMD_STOP);
      wire [DUE_W-1:0] eng_held_due_next = eng_intake_hit ? eng_intake_due_s2 : eng_held_due_q;
      wire [DUE_W-1:0] eng_held_age_next = eng_sample_lo_next - eng_held_due_next;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eng_start_due_q  <= 1'b0;
          eng_held_ready_q <= 1'b0;
        end else begin
          if (eng_latch) begin
            eng_start_due_q <= eng_staged_write ? eng_shadow_sample_due :
                (eng_staged_sample_q == eng_latch_sample);
          end
          eng_held_ready_q <= !eng_held_age_next[DUE_W-1];
        end
      end

      // Data registers, meaningful only under their flags
      always @(posedge clk) begin
        if (eng_intake_hit) begin
          eng_held_due_q <= eng_intake_due_s2;
          eng_held_data_q <= eng_intake_data_s2;
          eng_held_red_q <= {
            reduce_step(
                eng_intake_data_step_s2,
                sec_length(
                    eng_staged_sec_q[SEC_DATA_LEN_LSB+:SEC_LEN_W]
                ),
                3'd0
            ),
            reduce_step(
                eng_intake_pilot_step_s2,
                sec_length(
                    eng_staged_sec_q[SEC_PILOT_LEN_LSB+:SEC_LEN_W]
                ),
                3'd0
            )
          };
        end
        if (eng_hold_hit && (eng_hold_op != CMD_STOP)) begin
          eng_staged_cfg_q <= eng_shadow_cfg;
          eng_staged_taps_q <= eng_shadow_taps;
          eng_staged_carr_q <= eng_shadow_carr_rate;
          eng_staged_code_q <= eng_shadow_code_rate;
          eng_staged_frac_q <= eng_shadow_frac;
          eng_staged_phase_q <= eng_shadow_phase;
          eng_staged_sample_q <= eng_shadow_sample;
          eng_staged_warm_q <= eng_shadow_warm;
          eng_staged_red_q <= {eng_hold_data_red, eng_hold_pilot_red};
        end
        if (eng_hold_hit && (eng_hold_op == CMD_START)) begin
          eng_staged_sec_q <= eng_shadow_sec;
        end
        if (eng_post_hot[slot]) begin
          eng_dump_lo_q <= eng_post_sample_lo;
        end
      end

      assign eng_state_flat[CH_STATE_W*slot+:CH_STATE_W] = eng_state_q;
      assign eng_gen_flat[GEN_W*slot+:GEN_W] = eng_gen_q;
      assign eng_commit_flat[slot] = eng_commit_q;
      assign eng_restart_flat[slot] = eng_restart_q;
      assign eng_start_due_flat[slot] = eng_start_due_q;
      assign eng_held_ready_flat[slot] = eng_held_ready_q;
      assign eng_stage_pending_flat[slot] = eng_stage_pending_q;
      assign eng_held_valid_flat[slot] = eng_held_valid_q;
      assign eng_held_due_flat[DUE_W*slot+:DUE_W] = eng_held_due_q;
      assign eng_held_data_flat[UP_W*slot+:UP_W] = eng_held_data_q;
      assign eng_held_red_flat[2*SEC_POS_W*slot+:2*SEC_POS_W] = eng_held_red_q;
      assign eng_staged_cfg_flat[32*slot+:32] = eng_staged_cfg_q;
      assign eng_staged_taps_flat[TAPS_W*slot+:TAPS_W] = eng_staged_taps_q;
      assign eng_staged_carr_flat[CARR_RATE_W*slot+:CARR_RATE_W] = eng_staged_carr_q;
      assign eng_staged_code_flat[CODE_RATE_W*slot+:CODE_RATE_W] = eng_staged_code_q;
      assign eng_staged_frac_flat[CODE_FRAC_W*slot+:CODE_FRAC_W] = eng_staged_frac_q;
      assign eng_staged_phase_flat[CARR_START_W*slot+:CARR_START_W] = eng_staged_phase_q;
      assign eng_staged_sample_flat[SAMPLE_COUNT_W*slot+:SAMPLE_COUNT_W] = eng_staged_sample_q;
      assign eng_staged_warm_flat[WARM_W*slot+:WARM_W] = eng_staged_warm_q;
      assign eng_staged_red_flat[2*SEC_POS_W*slot+:2*SEC_POS_W] = eng_staged_red_q;
      assign eng_staged_sec_flat[32*slot+:32] = eng_staged_sec_q;
      assign eng_dump_lo_flat[DUE_W*slot+:DUE_W] = eng_dump_lo_q;
    end
  endgenerate

  // Pipeline read port
  assign eng_state_s0 = eng_state_flat[CH_STATE_W*eng_slot_s0+:CH_STATE_W];
  assign eng_gen_s0 = eng_gen_flat[GEN_W*eng_slot_s0+:GEN_W];
  assign eng_commit_pending_s0 = eng_commit_flat[eng_slot_s0];
  assign eng_restart_pending_s0 = eng_restart_flat[eng_slot_s0];
  assign eng_stage_pending_s0 = eng_stage_pending_flat[eng_slot_s0];
  assign eng_held_valid_s0 = eng_held_valid_flat[eng_slot_s0];
  assign eng_held_ready_s0 = eng_held_ready_flat[eng_slot_s0];

  wire [UP_W-1:0] eng_held_data_s0 = eng_held_data_flat[UP_W*eng_slot_s0+:UP_W];
  wire [2*SEC_POS_W-1:0] eng_held_red_s0 = eng_held_red_flat[2*SEC_POS_W*eng_slot_s0+:2*SEC_POS_W];
  wire [2*SEC_POS_W-1:0] eng_staged_red_s0 = eng_staged_red_flat[2*SEC_POS_W*eng_slot_s0+:2*SEC_POS_W];

  assign eng_held_carr_rate_s0 = eng_held_data_s0[UP_CARR_RATE_LSB+:CARR_RATE_W];
  assign eng_held_code_rate_s0 = eng_held_data_s0[UP_CODE_RATE_LSB+:CODE_RATE_W];
  assign eng_held_status_s0 = eng_held_data_s0[UP_STATUS_LSB+:STATUS_W];
  assign eng_held_stage_valid_s0 = eng_held_data_s0[UP_STAGE_VALID];
  assign eng_held_pilot_off_s0 = eng_held_data_s0[UP_PILOT_OFF_LSB+:SEC_POS_W];
  assign eng_held_data_off_s0 = eng_held_data_s0[UP_DATA_OFF_LSB+:SEC_POS_W];
  assign eng_held_polarity_s0 = eng_held_data_s0[UP_POLARITY];
  assign eng_held_wipe_s0 = eng_held_data_s0[UP_WIPE];
  assign eng_held_long_s0 = eng_held_data_s0[UP_LONG];
  assign eng_held_pilot_red_s0 = eng_held_red_s0[0+:SEC_POS_W];
  assign eng_held_data_red_s0 = eng_held_red_s0[SEC_POS_W+:SEC_POS_W];

  assign eng_staged_cfg_s0 = eng_staged_cfg_flat[32*eng_slot_s0+:32];
  assign eng_staged_taps_s0 = eng_staged_taps_flat[TAPS_W*eng_slot_s0+:TAPS_W];
  assign eng_staged_carr_rate_s0 = eng_staged_carr_flat[CARR_RATE_W*eng_slot_s0+:CARR_RATE_W];
  assign eng_staged_code_rate_s0 = eng_staged_code_flat[CODE_RATE_W*eng_slot_s0+:CODE_RATE_W];
  assign eng_staged_frac_s0 = eng_staged_frac_flat[CODE_FRAC_W*eng_slot_s0+:CODE_FRAC_W];
  assign eng_staged_phase_s0 = eng_staged_phase_flat[CARR_START_W*eng_slot_s0+:CARR_START_W];
  assign eng_start_due_s0 = eng_start_due_flat[eng_slot_s0];
  assign eng_staged_warm_s0 = eng_staged_warm_flat[WARM_W*eng_slot_s0+:WARM_W];
  assign eng_staged_pilot_red_s0 = eng_staged_red_s0[0+:SEC_POS_W];
  assign eng_staged_data_red_s0 = eng_staged_red_s0[SEC_POS_W+:SEC_POS_W];
  assign eng_staged_sec_s0 = eng_staged_sec_flat[32*eng_slot_s0+:32];

  // Write-back port: a dump whose sample finds the channel stopped is not posted,
  // and an update applying on the dump sample shows its rates in the record

  assign eng_state_s6 = eng_state_flat[CH_STATE_W*eng_slot_s6+:CH_STATE_W];
  assign eng_stop_pending_s6 = eng_hold_valid && (eng_hold_slot == eng_slot_s6) && (eng_hold_op == CMD_STOP);
  assign eng_stop_sample_lo_s6 = eng_hold_sample_lo;
  assign eng_held_valid_s6 = eng_held_valid_flat[eng_slot_s6];
  assign eng_held_due_lo_s6 = eng_held_due_flat[DUE_W*eng_slot_s6+:DUE_W];
  assign eng_held_carr_rate_s6 = eng_held_data_flat[UP_W*eng_slot_s6+UP_CARR_RATE_LSB+:CARR_RATE_W];
  assign eng_held_code_rate_s6 = eng_held_data_flat[UP_W*eng_slot_s6+UP_CODE_RATE_LSB+:CODE_RATE_W];
  assign eng_held_status_s6 = eng_held_data_flat[UP_W*eng_slot_s6+UP_STATUS_LSB+:STATUS_W];

endmodule
