// Records that leave the slot pipeline. Stage 4 registers the measurement
// capture on an epoch sample and the codeless tap on every sample. Stage 6
// assembles the dump record, drops it when a stop takes effect on the dump
// sample, and flags a pilot dump that comes too soon after the previous one.
module jnd_engine_dump (
    clk,
    rst_n,
    eng_valid_s0,
    eng_active_s0,
    eng_reload_s0,
    eng_slot_s0,
    eng_valid_s4,
    eng_active_s4,
    eng_slot_s4,
    eng_state_s4,
    eng_gen_s4,
    eng_epoch_s4,
    eng_status_s4,
    eng_phase_s4,
    eng_cycles_s4,
    eng_frac_s4,
    eng_carr_rate_s4,
    eng_code_rate_s4,
    eng_pilot_eff_s4,
    eng_epoch_begin_s4,
    eng_ctx_cfg_s4,
    cg_chip,
    eng_slot_s6,
    eng_gen_s6,
    eng_sample_next_s6,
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
    eng_spacing_sync_s6,
    eng_sum_s6,
    eng_sat_s6,
    eng_blank_count_s6,
    eng_ctx_cfg_s6,
    eng_ctx_sec_s6,
    eng_ctx_wipe_s6,
    eng_ctx_long_s6,
    eng_ctx_polarity_s6,
    eng_ctx_carr_rate_s6,
    eng_ctx_code_rate_s6,
    eng_ctx_status_s6,
    eng_ctx_pilot_off_s6,
    eng_ctx_data_off_s6,
    eng_ctx_warm_ladder_s6,
    eng_ctx_warm_s6,
    eng_state_s6,
    eng_stop_pending_s6,
    eng_stop_sample_lo_s6,
    eng_held_valid_s6,
    eng_held_due_lo_s6,
    eng_held_carr_rate_s6,
    eng_held_code_rate_s6,
    eng_held_status_s6,
    eng_cap_wr_valid,
    eng_cap_wr_slot,
    eng_cap_wr_data,
    eng_tap_valid,
    eng_tap_slot,
    eng_tap_data,
    eng_mbox_wr_valid,
    eng_mbox_wr_slot,
    eng_mbox_wr_data,
    eng_post_hot,
    eng_post_sample_lo,
    eng_last_dump_flat,
    eng_sat,
    eng_spacing
);

  parameter integer ENGINE = 0;

  `include "jnd_defs.vh"

  localparam integer DUE_W = 16;
  localparam integer ACCS_W = NUM_ACC * 2 * ACC_W;
  localparam [ENGINE_W-1:0] ENGINE_ID = ENGINE[ENGINE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire eng_valid_s0;
  input wire eng_active_s0;
  input wire eng_reload_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire eng_valid_s4;
  input wire eng_active_s4;
  input wire [SLOT_W-1:0] eng_slot_s4;
  input wire [CH_STATE_W-1:0] eng_state_s4;
  input wire [GEN_W-1:0] eng_gen_s4;
  input wire eng_epoch_s4;
  input wire [STATUS_W-1:0] eng_status_s4;
  input wire [CARR_PHASE_W-1:0] eng_phase_s4;
  input wire [CARR_CYCLES_W-1:0] eng_cycles_s4;
  input wire [CODE_FRAC_W-1:0] eng_frac_s4;
  input wire [CARR_RATE_W-1:0] eng_carr_rate_s4;
  input wire [CODE_RATE_W-1:0] eng_code_rate_s4;
  input wire [SEC_POS_W-1:0] eng_pilot_eff_s4;
  input wire eng_epoch_begin_s4;
  // The tap reads only the input select of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] eng_ctx_cfg_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHIP_W-1:0] cg_chip;
  input wire [SLOT_W-1:0] eng_slot_s6;
  input wire [GEN_W-1:0] eng_gen_s6;
  input wire [SAMPLE_COUNT_W-1:0] eng_sample_next_s6;
  input wire eng_dump_s6;
  input wire eng_pilot_done_s6;
  input wire eng_data_done_s6;
  input wire eng_data_full_s6;
  input wire eng_first_s6;
  input wire [SEC_POS_W-1:0] eng_pilot_pos_s6;
  input wire [SEC_POS_W-1:0] eng_data_pos_s6;
  input wire [INT_LEN_W-1:0] eng_pilot_int_s6;
  input wire [INT_LEN_W-1:0] eng_data_int_s6;
  input wire eng_spacing_short_s6;
  input wire eng_spacing_sync_s6;
  input wire [ACCS_W-1:0] eng_sum_s6;
  input wire [NUM_ACC-1:0] eng_sat_s6;
  input wire [BLANK_COUNT_W-1:0] eng_blank_count_s6;
  input wire [31:0] eng_ctx_cfg_s6;
  input wire [31:0] eng_ctx_sec_s6;
  input wire eng_ctx_wipe_s6;
  input wire eng_ctx_long_s6;
  input wire eng_ctx_polarity_s6;
  input wire [CARR_RATE_W-1:0] eng_ctx_carr_rate_s6;
  input wire [CODE_RATE_W-1:0] eng_ctx_code_rate_s6;
  // The spacing check reads only the ladder state of the status word
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [STATUS_W-1:0] eng_ctx_status_s6;
  input wire [STATUS_W-1:0] eng_held_status_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SEC_POS_W-1:0] eng_ctx_pilot_off_s6;
  input wire [SEC_POS_W-1:0] eng_ctx_data_off_s6;
  input wire [LADDER_W-1:0] eng_ctx_warm_ladder_s6;
  input wire eng_ctx_warm_s6;
  input wire [CH_STATE_W-1:0] eng_state_s6;
  input wire eng_stop_pending_s6;
  input wire [DUE_W-1:0] eng_stop_sample_lo_s6;
  input wire eng_held_valid_s6;
  input wire [DUE_W-1:0] eng_held_due_lo_s6;
  input wire [CARR_RATE_W-1:0] eng_held_carr_rate_s6;
  input wire [CODE_RATE_W-1:0] eng_held_code_rate_s6;
  output reg eng_cap_wr_valid;
  output reg [SLOT_W-1:0] eng_cap_wr_slot;
  output reg [MC_W-1:0] eng_cap_wr_data;
  output reg eng_tap_valid;
  output reg [SLOT_W-1:0] eng_tap_slot;
  output reg [TAP_W-1:0] eng_tap_data;
  output reg eng_mbox_wr_valid;
  output reg [SLOT_W-1:0] eng_mbox_wr_slot;
  output reg [DR_W-1:0] eng_mbox_wr_data;
  output reg [SLOTS_PER_ENGINE-1:0] eng_post_hot;
  output reg [DUE_W-1:0] eng_post_sample_lo;
  output wire [SLOTS_PER_ENGINE*9-1:0] eng_last_dump_flat;
  output reg eng_sat;
  output reg eng_spacing;

  // Per-slot results of the last posted pilot dump
  reg [NUM_ACC-1:0] eng_slot_last_sat[0:SLOTS_PER_ENGINE-1];
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_first_seen;

  // Capture on the epoch sample; a channel that is not active shows generation and state only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_cap_wr_valid <= 1'b0;
    end else begin
      eng_cap_wr_valid <= eng_valid_s4 && eng_epoch_s4;
    end
  end

  always @(posedge clk) begin
    eng_cap_wr_slot <= eng_slot_s4;
    eng_cap_wr_data <= {MC_W{1'b0}};
    eng_cap_wr_data[MC_GEN_LSB+:GEN_W] <= eng_gen_s4;
    eng_cap_wr_data[MC_STATE_LSB+:CH_STATE_W] <= eng_state_s4;
    if (eng_active_s4) begin
      eng_cap_wr_data[MC_FRAC_LSB+:CODE_FRAC_W] <= eng_frac_s4;
      eng_cap_wr_data[MC_CHIP_LSB+:CHIP_W] <= cg_chip;
      eng_cap_wr_data[MC_POS_LSB+:SEC_POS_W] <= eng_pilot_eff_s4;
      eng_cap_wr_data[MC_PHASE_LSB+:CARR_PHASE_W] <= eng_phase_s4;
      eng_cap_wr_data[MC_CYCLES_LSB+:CARR_CYCLES_W] <= eng_cycles_s4;
      eng_cap_wr_data[MC_CODE_RATE_LSB+:CODE_RATE_W] <= eng_code_rate_s4;
      eng_cap_wr_data[MC_CARR_RATE_LSB+:CARR_RATE_W] <= eng_carr_rate_s4;
      eng_cap_wr_data[MC_STATUS_LSB+:STATUS_W] <= eng_status_s4;
    end
  end

  // Codeless tap of every slot and sample, with the state before the sample's
  // advance and the code rate as the code NCO uses it
  wire [CODE_RATE_W-1:0] eng_code_rate_sat_s4 = eng_code_rate_s4[CODE_RATE_W-1] ? CODE_RATE_MAX :
      eng_code_rate_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_tap_valid <= 1'b0;
    end else begin
      eng_tap_valid <= eng_valid_s4;
    end
  end

  always @(posedge clk) begin
    eng_tap_slot <= eng_slot_s4;
    eng_tap_data <= {TAP_W{1'b0}};
    eng_tap_data[TAP_STATE_LSB+:CH_STATE_W] <= eng_state_s4;
    eng_tap_data[TAP_GEN_LSB+:GEN_W] <= eng_gen_s4;
    if (eng_active_s4) begin
      eng_tap_data[TAP_CARR_PHASE_LSB+:CARR_PHASE_W] <= eng_phase_s4;
      eng_tap_data[TAP_CARR_RATE_LSB+:CARR_RATE_W] <= eng_carr_rate_s4;
      eng_tap_data[TAP_CHIP_LSB+:CHIP_W] <= cg_chip;
      eng_tap_data[TAP_CODE_FRAC_LSB+:CODE_FRAC_W] <= eng_frac_s4;
      eng_tap_data[TAP_CODE_RATE_LSB+:CODE_RATE_W] <= eng_code_rate_sat_s4;
      eng_tap_data[TAP_EPOCH_LSB] <= eng_epoch_begin_s4;
      eng_tap_data[TAP_INPUT_LSB+:INPUT_SEL_W] <= {
        eng_ctx_cfg_s4[CFG_INPUT_HI], eng_ctx_cfg_s4[CFG_INPUT_LSB+:INPUT_SEL_W-1]
      };
    end
  end

  // Stage 6: dump record. A stop that takes effect on the dump sample cancels
  // it, and an update that applies on the dump sample gives the rates.
  wire [DUE_W-1:0] eng_held_age_s6 = eng_sample_next_s6[DUE_W-1:0] - eng_held_due_lo_s6;
  wire eng_held_due_s6 = eng_held_valid_s6 && !eng_held_age_s6[DUE_W-1];
  wire eng_stopped_s6 = (eng_state_s6 != CH_ACTIVE) ||
      (eng_stop_pending_s6 && (eng_stop_sample_lo_s6 == eng_sample_next_s6[DUE_W-1:0]));
  wire eng_post_s6 = eng_dump_s6 && !eng_stopped_s6;

  reg [DR_W-1:0] eng_record_s6;

  always @(*) begin
    eng_record_s6 = {DR_W{1'b0}};
    eng_record_s6[DR_ACC_LSB+:DR_ACC_W] = eng_sum_s6;
    eng_record_s6[DR_SAMPLE_LSB+:SAMPLE_COUNT_W] = eng_sample_next_s6;
    eng_record_s6[DR_GEN_LSB+:GEN_W] = eng_gen_s6;
    eng_record_s6[DR_PILOT_DONE] = eng_pilot_done_s6;
    eng_record_s6[DR_DATA_DONE] = eng_data_done_s6;
    eng_record_s6[DR_DATA_FULL] = eng_data_full_s6;
    eng_record_s6[DR_FIRST] = eng_first_s6;
    eng_record_s6[DR_BLANK_LSB+:BLANK_COUNT_W] = eng_blank_count_s6;
    eng_record_s6[DR_SAT_LSB+:NUM_ACC] = eng_sat_s6;
    eng_record_s6[DR_PILOT_POS_LSB+:SEC_POS_W] = eng_pilot_pos_s6;
    eng_record_s6[DR_DATA_POS_LSB+:SEC_POS_W] = eng_data_pos_s6;
    eng_record_s6[DR_PILOT_LEN_LSB+:INT_LEN_W] = eng_pilot_int_s6;
    eng_record_s6[DR_DATA_LEN_LSB+:INT_LEN_W] = eng_data_int_s6;
    eng_record_s6[DR_WIPE] = eng_ctx_wipe_s6;
    eng_record_s6[DR_LONG] = eng_ctx_long_s6;
    eng_record_s6[DR_POLARITY] = eng_ctx_polarity_s6;
    eng_record_s6[DR_PROFILE_LSB+:PROFILE_W] = eng_ctx_cfg_s6[CFG_PROFILE_LSB+:PROFILE_W];
    eng_record_s6[DR_CARR_RATE_LSB+:CARR_RATE_W] = eng_held_due_s6 ? eng_held_carr_rate_s6 :
        eng_ctx_carr_rate_s6;
    eng_record_s6[DR_CODE_RATE_LSB+:CODE_RATE_W] = eng_held_due_s6 ? eng_held_code_rate_s6 :
        eng_ctx_code_rate_s6;
    eng_record_s6[DR_PILOT_OFF_LSB+:SEC_POS_W] = eng_ctx_pilot_off_s6;
    eng_record_s6[DR_DATA_OFF_LSB+:SEC_POS_W] = eng_ctx_data_off_s6;
    eng_record_s6[DR_WARM_LADDER_LSB+:LADDER_W] = eng_ctx_warm_ladder_s6;
    eng_record_s6[DR_WARM] = eng_ctx_warm_s6;
    eng_record_s6[DR_CHANNEL_LSB+:CHANNEL_W] = {ENGINE_ID, eng_slot_s6};
    eng_record_s6[DR_CFG_LSB+:32] = eng_ctx_cfg_s6;
    eng_record_s6[DR_SEC_LSB+:32] = eng_ctx_sec_s6;
  end

  // A pilot dump other than the first after a start or restart is too close
  // to the previous one below the dump spacing limit, or below the sync
  // spacing limit while the status word in force on the dump sample shows
  // phase lock, the state in which the loop's sync jobs run
  wire [LADDER_W-1:0] eng_ladder_s6 = eng_held_due_s6 ?
      eng_held_status_s6[ST_LADDER_LSB+:LADDER_W] : eng_ctx_status_s6[ST_LADDER_LSB+:LADDER_W];
  wire eng_too_close_s6 = eng_spacing_short_s6 ||
      (eng_spacing_sync_s6 && (eng_ladder_s6 == LADDER_PHASE_LOCK));
  wire eng_spacing_s6 = eng_post_s6 && eng_pilot_done_s6 && !eng_first_s6 && eng_too_close_s6;

  // The record is registered once more before the mailbox RAM, whose write
  // pins need most of a cycle of setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_mbox_wr_valid <= 1'b0;
    end else begin
      eng_mbox_wr_valid <= eng_post_s6;
    end
  end

  always @(posedge clk) begin
    eng_mbox_wr_slot <= eng_slot_s6;
    eng_mbox_wr_data <= eng_record_s6;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_post_hot <= {SLOTS_PER_ENGINE{1'b0}};
      eng_sat <= 1'b0;
      eng_spacing <= 1'b0;
    end else begin
      eng_post_hot <= (eng_post_s6 && eng_pilot_done_s6) ? (8'd1 << eng_slot_s6) : 8'd0;
      eng_sat <= eng_post_s6 && (|eng_sat_s6);
      eng_spacing <= eng_spacing_s6;
    end
  end

  always @(posedge clk) begin
    eng_post_sample_lo <= eng_sample_next_s6[DUE_W-1:0];
  end

  // Last pilot dump of each slot, for host reads
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_slot_first_seen <= {SLOTS_PER_ENGINE{1'b0}};
      for (slot = 0; slot < SLOTS_PER_ENGINE; slot = slot + 1) begin
        eng_slot_last_sat[slot] <= {NUM_ACC{1'b0}};
      end
    end else begin
      if (eng_valid_s0 && eng_active_s0 && eng_reload_s0) begin
        eng_slot_first_seen[eng_slot_s0] <= 1'b0;
      end
      if (eng_post_s6 && eng_pilot_done_s6) begin
        eng_slot_last_sat[eng_slot_s6] <= eng_sat_s6;
        if (eng_first_s6) begin
          eng_slot_first_seen[eng_slot_s6] <= 1'b1;
        end
      end
    end
  end

  genvar view;
  generate
    for (view = 0; view < SLOTS_PER_ENGINE; view = view + 1) begin : g_view
      assign eng_last_dump_flat[9*view+:9] = {
        eng_slot_first_seen[view], 1'b0, eng_slot_last_sat[view]
      };
    end
  endgenerate

endmodule
