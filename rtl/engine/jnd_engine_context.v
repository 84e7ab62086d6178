// Stage 0 of the slot pipeline: the channel context of each slot and the
// applies at the start of a sample. A due loop update sets the rates and status
// word, a pilot dump sample takes stage fields, commits and restarts, and the
// start sample loads the staged context. The context is written back in the
// same cycle, and stages 4 and 6 read it again for their own slots.
module jnd_engine_context (
    clk,
    rst_n,
    eng_valid_s0,
    eng_slot_s0,
    eng_state_s0,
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
    eng_start_due_s0,
    eng_staged_warm_s0,
    eng_staged_pilot_red_s0,
    eng_staged_data_red_s0,
    eng_staged_sec_s0,
    eng_dumped_s0,
    eng_start_s0,
    eng_active_s0,
    eng_pilot_dump_s0,
    eng_restart_s0,
    eng_reload_s0,
    eng_clear_s0,
    eng_activate_s0,
    eng_restart_apply_s0,
    eng_commit_apply_s0,
    eng_held_apply_s0,
    eng_stage_defer_s0,
    eng_stage_apply_s0,
    eng_input_s0,
    eng_carr_rate_s0,
    eng_code_rate_s0,
    eng_status_s0,
    eng_taps_s0,
    eng_pilot_len_field_s0,
    eng_data_len_field_s0,
    eng_pilot_red_s0,
    eng_data_red_s0,
    eng_slot_s4,
    eng_ctx_cfg_s4,
    eng_ctx_wipe_s4,
    eng_ctx_polarity_s4,
    eng_ctx_long_s4,
    eng_slot_s6,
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
    eng_status_flat
);

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam [31:0] CODE_DEF_MASK = (32'd1 << CFG_DATA_EN) | (32'd1 << CFG_PILOT_MEM) |
      (32'd1 << CFG_DATA_MEM);

  input wire clk;
  input wire rst_n;
  input wire eng_valid_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire [CH_STATE_W-1:0] eng_state_s0;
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
  input wire eng_start_due_s0;
  input wire [WARM_W-1:0] eng_staged_warm_s0;
  input wire [SEC_POS_W-1:0] eng_staged_pilot_red_s0;
  input wire [SEC_POS_W-1:0] eng_staged_data_red_s0;
  input wire [31:0] eng_staged_sec_s0;
  input wire eng_dumped_s0;
  output wire eng_start_s0;
  output wire eng_active_s0;
  output wire eng_pilot_dump_s0;
  output wire eng_restart_s0;
  output wire eng_reload_s0;
  output wire eng_clear_s0;
  output wire eng_activate_s0;
  output wire eng_restart_apply_s0;
  output wire eng_commit_apply_s0;
  output wire eng_held_apply_s0;
  output wire eng_stage_defer_s0;
  output wire eng_stage_apply_s0;
  output wire [INPUT_SEL_W-1:0] eng_input_s0;
  output reg [CARR_RATE_W-1:0] eng_carr_rate_s0;
  output reg [CODE_RATE_W-1:0] eng_code_rate_s0;
  output reg [STATUS_W-1:0] eng_status_s0;
  output reg [TAPS_W-1:0] eng_taps_s0;
  output wire [SEC_LEN_W-1:0] eng_pilot_len_field_s0;
  output wire [SEC_LEN_W-1:0] eng_data_len_field_s0;
  output reg [SEC_POS_W-1:0] eng_pilot_red_s0;
  output reg [SEC_POS_W-1:0] eng_data_red_s0;
  input wire [SLOT_W-1:0] eng_slot_s4;
  output wire [31:0] eng_ctx_cfg_s4;
  output wire eng_ctx_wipe_s4;
  output wire eng_ctx_polarity_s4;
  output wire eng_ctx_long_s4;
  input wire [SLOT_W-1:0] eng_slot_s6;
  output wire [31:0] eng_ctx_cfg_s6;
  output wire [31:0] eng_ctx_sec_s6;
  output wire eng_ctx_wipe_s6;
  output wire eng_ctx_long_s6;
  output wire eng_ctx_polarity_s6;
  output wire [CARR_RATE_W-1:0] eng_ctx_carr_rate_s6;
  output wire [CODE_RATE_W-1:0] eng_ctx_code_rate_s6;
  output wire [STATUS_W-1:0] eng_ctx_status_s6;
  output wire [SEC_POS_W-1:0] eng_ctx_pilot_off_s6;
  output wire [SEC_POS_W-1:0] eng_ctx_data_off_s6;
  output wire [LADDER_W-1:0] eng_ctx_warm_ladder_s6;
  output wire eng_ctx_warm_s6;
  output wire [SLOTS_PER_ENGINE*STATUS_W-1:0] eng_status_flat;

  // Per-slot context
  reg [CARR_RATE_W-1:0] eng_slot_carr_rate[0:SLOTS_PER_ENGINE-1];
  reg [CODE_RATE_W-1:0] eng_slot_code_rate[0:SLOTS_PER_ENGINE-1];
  reg [STATUS_W-1:0] eng_slot_status[0:SLOTS_PER_ENGINE-1];
  reg [31:0] eng_slot_cfg[0:SLOTS_PER_ENGINE-1];
  reg [TAPS_W-1:0] eng_slot_taps[0:SLOTS_PER_ENGINE-1];
  reg [31:0] eng_slot_sec[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] eng_slot_pilot_off[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] eng_slot_data_off[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] eng_slot_pilot_red[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] eng_slot_data_red[0:SLOTS_PER_ENGINE-1];
  reg [LADDER_W-1:0] eng_slot_warm_ladder[0:SLOTS_PER_ENGINE-1];
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_polarity;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_wipe;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_long;
  reg [SLOTS_PER_ENGINE-1:0] eng_slot_warm_en;

  // Applies on the state at the start of the sample
  assign eng_start_s0 = (eng_state_s0 == CH_ARMED) && eng_start_due_s0;
  wire eng_was_active_s0 = (eng_state_s0 == CH_ACTIVE);
  assign eng_active_s0 = eng_was_active_s0 || eng_start_s0;
  assign eng_pilot_dump_s0 = eng_was_active_s0 && eng_dumped_s0;
  assign eng_restart_s0 = eng_pilot_dump_s0 && eng_restart_pending_s0;
  wire eng_commit_s0 = eng_pilot_dump_s0 && eng_commit_pending_s0 && !eng_restart_pending_s0;
  wire eng_held_s0 = eng_was_active_s0 && eng_held_valid_s0 && eng_held_ready_s0 && !eng_restart_s0;
  wire eng_stage_s0 = eng_pilot_dump_s0 && !eng_restart_s0 &&
      (eng_stage_pending_s0 || (eng_held_s0 && eng_held_stage_valid_s0));
  assign eng_reload_s0 = eng_start_s0 || eng_restart_s0;
  assign eng_clear_s0  = eng_reload_s0 || eng_commit_s0;
  wire eng_warm_s0 = eng_staged_warm_s0[WARM_EN];

  assign eng_activate_s0 = eng_valid_s0 && eng_start_s0;
  assign eng_restart_apply_s0 = eng_valid_s0 && eng_restart_s0;
  assign eng_commit_apply_s0 = eng_valid_s0 && eng_commit_s0;
  assign eng_held_apply_s0 = eng_valid_s0 && eng_held_s0;
  assign eng_stage_defer_s0 = eng_valid_s0 && eng_held_s0 && eng_held_stage_valid_s0 &&
      !eng_stage_s0;
  assign eng_stage_apply_s0 = eng_valid_s0 && eng_stage_s0;

  reg [31:0] eng_cfg_s0;
  reg [31:0] eng_sec_s0;
  reg [SEC_POS_W-1:0] eng_pilot_off_s0;
  reg [SEC_POS_W-1:0] eng_data_off_s0;
  reg eng_polarity_s0;
  reg eng_wipe_s0;
  reg eng_long_s0;
  reg [LADDER_W-1:0] eng_warm_ladder_s0;
  reg eng_warm_en_s0;

  always @(*) begin
    eng_carr_rate_s0 = eng_slot_carr_rate[eng_slot_s0];
    eng_code_rate_s0 = eng_slot_code_rate[eng_slot_s0];
    eng_status_s0 = eng_slot_status[eng_slot_s0];
    eng_cfg_s0 = eng_slot_cfg[eng_slot_s0];
    eng_taps_s0 = eng_slot_taps[eng_slot_s0];
    eng_sec_s0 = eng_slot_sec[eng_slot_s0];
    eng_pilot_off_s0 = eng_slot_pilot_off[eng_slot_s0];
    eng_data_off_s0 = eng_slot_data_off[eng_slot_s0];
    eng_pilot_red_s0 = eng_slot_pilot_red[eng_slot_s0];
    eng_data_red_s0 = eng_slot_data_red[eng_slot_s0];
    eng_polarity_s0 = eng_slot_polarity[eng_slot_s0];
    eng_wipe_s0 = eng_slot_wipe[eng_slot_s0];
    eng_long_s0 = eng_slot_long[eng_slot_s0];
    eng_warm_ladder_s0 = eng_slot_warm_ladder[eng_slot_s0];
    eng_warm_en_s0 = eng_slot_warm_en[eng_slot_s0];

    // Loop update: rates and status at its sample, stage fields at a pilot dump
    if (eng_held_s0) begin
      eng_carr_rate_s0 = eng_held_carr_rate_s0;
      eng_code_rate_s0 = eng_held_code_rate_s0;
      eng_status_s0 = eng_held_status_s0;
    end
    if (eng_stage_s0) begin
      eng_pilot_off_s0 = eng_held_pilot_off_s0;
      eng_data_off_s0 = eng_held_data_off_s0;
      eng_pilot_red_s0 = eng_held_pilot_red_s0;
      eng_data_red_s0 = eng_held_data_red_s0;
      eng_polarity_s0 = eng_held_polarity_s0;
      eng_wipe_s0 = eng_held_wipe_s0;
      eng_long_s0 = eng_held_long_s0;
    end

    // Commit and restart copy the committable part; the code definition stays
    if (eng_commit_s0 || eng_restart_s0) begin
      eng_cfg_s0  = (eng_staged_cfg_s0 & ~CODE_DEF_MASK) | (eng_cfg_s0 & CODE_DEF_MASK);
      eng_taps_s0 = eng_staged_taps_s0;
    end

    // Start and restart load rates and warm fields
    if (eng_reload_s0) begin
      eng_carr_rate_s0 = eng_staged_carr_rate_s0;
      eng_code_rate_s0 = eng_staged_code_rate_s0;
      eng_status_s0 = {STATUS_W{1'b0}};
      eng_pilot_off_s0 = eng_warm_s0 ? eng_staged_warm_s0[WARM_PILOT_OFF_LSB+:SEC_POS_W] :
          {SEC_POS_W{1'b0}};
      eng_data_off_s0 = eng_warm_s0 ? eng_staged_warm_s0[WARM_DATA_OFF_LSB+:SEC_POS_W] :
          {SEC_POS_W{1'b0}};
      eng_pilot_red_s0 = eng_warm_s0 ? eng_staged_pilot_red_s0 : {SEC_POS_W{1'b0}};
      eng_data_red_s0 = eng_warm_s0 ? eng_staged_data_red_s0 : {SEC_POS_W{1'b0}};
      eng_polarity_s0 = eng_warm_s0 && eng_staged_warm_s0[WARM_POLARITY];
      eng_wipe_s0 = eng_warm_s0 && eng_staged_warm_s0[WARM_WIPE];
      eng_long_s0 = eng_warm_s0 && eng_staged_warm_s0[WARM_LONG];
      eng_warm_ladder_s0 = eng_warm_s0 ? eng_staged_warm_s0[WARM_LADDER_LSB+:LADDER_W] :
          {LADDER_W{1'b0}};
      eng_warm_en_s0 = eng_warm_s0;
    end
    if (eng_start_s0) begin
      eng_cfg_s0  = eng_staged_cfg_s0;
      eng_taps_s0 = eng_staged_taps_s0;
      eng_sec_s0  = eng_staged_sec_s0;
    end
  end

  assign eng_input_s0 = {eng_cfg_s0[CFG_INPUT_HI], eng_cfg_s0[CFG_INPUT_LSB+:INPUT_SEL_W-1]};
  assign eng_pilot_len_field_s0 = eng_sec_s0[SEC_PILOT_LEN_LSB+:SEC_LEN_W];
  assign eng_data_len_field_s0 = eng_sec_s0[SEC_DATA_LEN_LSB+:SEC_LEN_W];

  // Write-back, in time for the slot's next stage 0 eight cycles on
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_slot_polarity <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_wipe <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_long <= {SLOTS_PER_ENGINE{1'b0}};
      eng_slot_warm_en <= {SLOTS_PER_ENGINE{1'b0}};
      for (slot = 0; slot < SLOTS_PER_ENGINE; slot = slot + 1) begin
        eng_slot_status[slot] <= {STATUS_W{1'b0}};
      end
    end else if (eng_valid_s0 && eng_active_s0) begin
      eng_slot_status[eng_slot_s0] <= eng_status_s0;
      eng_slot_polarity[eng_slot_s0] <= eng_polarity_s0;
      eng_slot_wipe[eng_slot_s0] <= eng_wipe_s0;
      eng_slot_long[eng_slot_s0] <= eng_long_s0;
      eng_slot_warm_en[eng_slot_s0] <= eng_warm_en_s0;
    end
  end

  always @(posedge clk) begin
    if (eng_valid_s0 && eng_active_s0) begin
      eng_slot_carr_rate[eng_slot_s0] <= eng_carr_rate_s0;
      eng_slot_code_rate[eng_slot_s0] <= eng_code_rate_s0;
      eng_slot_cfg[eng_slot_s0] <= eng_cfg_s0;
      eng_slot_taps[eng_slot_s0] <= eng_taps_s0;
      eng_slot_sec[eng_slot_s0] <= eng_sec_s0;
      eng_slot_pilot_off[eng_slot_s0] <= eng_pilot_off_s0;
      eng_slot_data_off[eng_slot_s0] <= eng_data_off_s0;
      eng_slot_pilot_red[eng_slot_s0] <= eng_pilot_red_s0;
      eng_slot_data_red[eng_slot_s0] <= eng_data_red_s0;
      eng_slot_warm_ladder[eng_slot_s0] <= eng_warm_ladder_s0;
    end
  end

  // Reads for stage 4
  assign eng_ctx_cfg_s4 = eng_slot_cfg[eng_slot_s4];
  assign eng_ctx_wipe_s4 = eng_slot_wipe[eng_slot_s4];
  assign eng_ctx_polarity_s4 = eng_slot_polarity[eng_slot_s4];
  assign eng_ctx_long_s4 = eng_slot_long[eng_slot_s4];

  // Reads for the dump record in stage 6
  assign eng_ctx_cfg_s6 = eng_slot_cfg[eng_slot_s6];
  assign eng_ctx_sec_s6 = eng_slot_sec[eng_slot_s6];
  assign eng_ctx_wipe_s6 = eng_slot_wipe[eng_slot_s6];
  assign eng_ctx_long_s6 = eng_slot_long[eng_slot_s6];
  assign eng_ctx_polarity_s6 = eng_slot_polarity[eng_slot_s6];
  assign eng_ctx_carr_rate_s6 = eng_slot_carr_rate[eng_slot_s6];
  assign eng_ctx_code_rate_s6 = eng_slot_code_rate[eng_slot_s6];
  assign eng_ctx_status_s6 = eng_slot_status[eng_slot_s6];
  assign eng_ctx_pilot_off_s6 = eng_slot_pilot_off[eng_slot_s6];
  assign eng_ctx_data_off_s6 = eng_slot_data_off[eng_slot_s6];
  assign eng_ctx_warm_ladder_s6 = eng_slot_warm_ladder[eng_slot_s6];
  assign eng_ctx_warm_s6 = eng_slot_warm_en[eng_slot_s6];

  // Status words for host reads
  genvar view;
  generate
    for (view = 0; view < SLOTS_PER_ENGINE; view = view + 1) begin : g_view
      assign eng_status_flat[STATUS_W*view+:STATUS_W] = eng_slot_status[view];
    end
  endgenerate

endmodule
