// Slot pipeline of a correlator engine: carrier and code NCOs, wipe-off, seven
// accumulators, integration counting and the dump and capture records. Each
// cycle one slot enters stage 0, where held updates, commits, restarts and
// starts are applied to the state at the start of the sample; the code
// generator sees the slot in stage 2 and answers in stage 4, the accumulators
// close in stage 5 and the dump record leaves in stage 6, so a slot's
// read-modify-write loop closes within the eight cycles of a sample.
module jnd_engine_pipe (
    clk,
    rst_n,
    proc_sample,
    proc_sample_next,
    proc_epoch,
    proc_i,
    proc_q,
    proc_blank,
    r_valid,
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
    r_activate,
    r_restart_apply,
    r_commit_apply,
    r_held_apply,
    r_stage_defer,
    r_stage_apply,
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
    mbox_wr_valid,
    mbox_wr_slot,
    mbox_wr_data,
    cap_wr_valid,
    cap_wr_slot,
    cap_wr_data,
    pipe_post_valid,
    pipe_post_slot,
    pipe_post_sample_lo,
    pipe_status_flat,
    pipe_last_dump_flat,
    eng_sat
);

  parameter integer ENGINE = 0;

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;
  localparam integer WARM_W = 20;
  localparam integer DUE_W = 16;
  localparam integer ACCS_W = NUM_ACC * 2 * ACC_W;
  localparam [ENGINE_W-1:0] ENGINE_ID = ENGINE[ENGINE_W-1:0];
  localparam [31:0] CODE_DEF_MASK = (32'd1 << CFG_DATA_EN) | (32'd1 << CFG_PILOT_MEM) |
      (32'd1 << CFG_DATA_MEM);
  localparam [BLANK_COUNT_W-1:0] BLANK_MAX = {BLANK_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [SAMPLE_COUNT_W-1:0] proc_sample;
  input wire [SAMPLE_COUNT_W-1:0] proc_sample_next;
  input wire proc_epoch;
  input wire [NUM_INPUTS*CS_W-1:0] proc_i;
  input wire [NUM_INPUTS*CS_W-1:0] proc_q;
  input wire [NUM_INPUTS-1:0] proc_blank;

  input wire r_valid;
  input wire [SLOT_W-1:0] rd_slot;
  input wire [CH_STATE_W-1:0] rd_state;
  input wire [GEN_W-1:0] rd_gen;
  input wire rd_commit;
  input wire rd_restart;
  input wire rd_stage_pending;
  input wire rd_held_valid;
  input wire [DUE_W-1:0] rd_held_due_lo;
  input wire [CARR_RATE_W-1:0] rd_held_carr_rate;
  input wire [CODE_RATE_W-1:0] rd_held_code_rate;
  input wire [STATUS_W-1:0] rd_held_status;
  input wire rd_held_stage_valid;
  input wire [SEC_POS_W-1:0] rd_held_pilot_off;
  input wire [SEC_POS_W-1:0] rd_held_data_off;
  input wire [SEC_POS_W-1:0] rd_held_pilot_off_red;
  input wire [SEC_POS_W-1:0] rd_held_data_off_red;
  input wire rd_held_polarity;
  input wire rd_held_wipe;
  input wire rd_held_long;
  input wire [31:0] rd_stg_cfg;
  input wire [TAPS_W-1:0] rd_stg_taps;
  input wire [CARR_RATE_W-1:0] rd_stg_carr_rate;
  input wire [CODE_RATE_W-1:0] rd_stg_code_rate;
  input wire [CODE_FRAC_W-1:0] rd_stg_frac;
  input wire [CARR_START_W-1:0] rd_stg_phase;
  input wire [SAMPLE_COUNT_W-1:0] rd_stg_sample;
  input wire [WARM_W-1:0] rd_stg_warm;
  input wire [SEC_POS_W-1:0] rd_stg_pilot_off_red;
  input wire [SEC_POS_W-1:0] rd_stg_data_off_red;
  input wire [31:0] rd_stg_sec;
  output wire [SLOT_W-1:0] wb_slot;
  input wire [CH_STATE_W-1:0] wb_state;
  input wire wb_stop_pending;
  input wire [DUE_W-1:0] wb_stop_sample_lo;
  input wire wb_held_valid;
  input wire [DUE_W-1:0] wb_held_due_lo;
  input wire [CARR_RATE_W-1:0] wb_held_carr_rate;
  input wire [CODE_RATE_W-1:0] wb_held_code_rate;
  output wire r_activate;
  output wire r_restart_apply;
  output wire r_commit_apply;
  output wire r_held_apply;
  output wire r_stage_defer;
  output wire r_stage_apply;

  output wire cg_op_valid;
  output wire [SLOT_W-1:0] cg_op_slot;
  output wire cg_op_first;
  output wire [1:0] cg_op_advance;
  output wire [SEC_POS_W-1:0] cg_op_pilot_pos;
  output wire [SEC_POS_W-1:0] cg_op_data_pos;
  // The slot echo is checked by the bound checker, and the data prompt reads
  // only the middle of the data window
  /* verilator lint_off UNUSEDSIGNAL */
  input wire cg_out_valid;
  input wire [SLOT_W-1:0] cg_out_slot;
  input wire [CHIP_WINDOW-1:0] cg_win_data;
  input wire [CHIP_WINDOW-1:0] cg_win_data_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHIP_WINDOW-1:0] cg_win_pilot;
  input wire [CHIP_WINDOW-1:0] cg_win_pilot_valid;
  input wire cg_sec_pilot;
  input wire cg_sec_data;
  input wire [CHIP_W-1:0] cg_chip;
  input wire cg_epoch;

  output reg mbox_wr_valid;
  output reg [SLOT_W-1:0] mbox_wr_slot;
  output reg [DR_W-1:0] mbox_wr_data;
  output reg cap_wr_valid;
  output reg [SLOT_W-1:0] cap_wr_slot;
  output reg [MC_W-1:0] cap_wr_data;
  output reg pipe_post_valid;
  output reg [SLOT_W-1:0] pipe_post_slot;
  output reg [DUE_W-1:0] pipe_post_sample_lo;
  output wire [SLOTS_PER_ENGINE*STATUS_W-1:0] pipe_status_flat;
  output wire [SLOTS_PER_ENGINE*9-1:0] pipe_last_dump_flat;
  output reg eng_sat;

  function [SEC_LEN_W-1:0] sec_length;
    input [SEC_LEN_W-1:0] field;
    begin
      sec_length = ((field == 8'd0) || (field > 8'd128)) ? 8'd128 : field;
    end
  endfunction

  // Integration length in epochs: 1 in the short stage, else 1 to 20
  function [INT_LEN_W-1:0] int_length;
    input long_stage;
    input [INT_LEN_W-1:0] field;
    begin
      if (!long_stage || (field == 5'd0)) begin
        int_length = 5'd1;
      end else if (field > INT_LEN_MAX[INT_LEN_W-1:0]) begin
        int_length = INT_LEN_MAX[INT_LEN_W-1:0];
      end else begin
        int_length = field;
      end
    end
  endfunction


  integer acc;

  // Per-slot state
  reg [CARR_PHASE_W-1:0] p_phase[0:SLOTS_PER_ENGINE-1];
  reg [CARR_CYCLES_W-1:0] p_cycles[0:SLOTS_PER_ENGINE-1];
  reg [CODE_FRAC_W-1:0] p_frac[0:SLOTS_PER_ENGINE-1];
  reg [CARR_RATE_W-1:0] p_carr_rate[0:SLOTS_PER_ENGINE-1];
  reg [CODE_RATE_W-1:0] p_code_rate[0:SLOTS_PER_ENGINE-1];
  reg [STATUS_W-1:0] p_status[0:SLOTS_PER_ENGINE-1];
  reg [31:0] p_cfg[0:SLOTS_PER_ENGINE-1];
  reg [TAPS_W-1:0] p_taps[0:SLOTS_PER_ENGINE-1];
  reg [31:0] p_sec[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_pilot_off[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_data_off[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_pilot_red[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_data_red[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_pilot_free[0:SLOTS_PER_ENGINE-1];
  reg [SEC_POS_W-1:0] p_data_free[0:SLOTS_PER_ENGINE-1];
  reg [INT_LEN_W-1:0] p_pilot_count[0:SLOTS_PER_ENGINE-1];
  reg [INT_LEN_W-1:0] p_data_count[0:SLOTS_PER_ENGINE-1];
  reg [LADDER_W-1:0] p_warm_ladder[0:SLOTS_PER_ENGINE-1];
  reg [ACCS_W-1:0] p_acc[0:SLOTS_PER_ENGINE-1];
  reg [NUM_ACC-1:0] p_sat[0:SLOTS_PER_ENGINE-1];
  reg [BLANK_COUNT_W-1:0] p_blank[0:SLOTS_PER_ENGINE-1];
  reg [NUM_ACC-1:0] p_last_sat[0:SLOTS_PER_ENGINE-1];
  reg [SLOTS_PER_ENGINE-1:0] p_polarity;
  reg [SLOTS_PER_ENGINE-1:0] p_wipe;
  reg [SLOTS_PER_ENGINE-1:0] p_long;
  reg [SLOTS_PER_ENGINE-1:0] p_warm_en;
  reg [SLOTS_PER_ENGINE-1:0] p_pilot_dump;
  reg [SLOTS_PER_ENGINE-1:0] p_data_dump;
  reg [SLOTS_PER_ENGINE-1:0] p_first;
  reg [SLOTS_PER_ENGINE-1:0] p_first_seen;

  // Stage 0: applies on the state at the start of the sample
  wire s0_start = (rd_state == CH_ARMED) && (rd_stg_sample == proc_sample);
  wire s0_was_active = (rd_state == CH_ACTIVE);
  wire s0_active = s0_was_active || s0_start;
  wire s0_pilot_dump = s0_was_active && p_pilot_dump[rd_slot];
  wire s0_restart = s0_pilot_dump && rd_restart;
  wire s0_commit = s0_pilot_dump && rd_commit && !rd_restart;
  wire [DUE_W-1:0] s0_due_age = proc_sample[DUE_W-1:0] - rd_held_due_lo;
  wire s0_held = s0_was_active && rd_held_valid && !s0_due_age[DUE_W-1] && !s0_restart;
  wire s0_stage = s0_pilot_dump && !s0_restart &&
      (rd_stage_pending || (s0_held && rd_held_stage_valid));
  wire s0_reload = s0_start || s0_restart;
  wire s0_clear = s0_reload || s0_commit;
  wire s0_warm = rd_stg_warm[WARM_EN];

  assign r_activate = r_valid && s0_start;
  assign r_restart_apply = r_valid && s0_restart;
  assign r_commit_apply = r_valid && s0_commit;
  assign r_held_apply = r_valid && s0_held;
  assign r_stage_defer = r_valid && s0_held && rd_held_stage_valid && !s0_stage;
  assign r_stage_apply = r_valid && s0_stage;

  reg [CARR_RATE_W-1:0] e_carr_rate;
  reg [CODE_RATE_W-1:0] e_code_rate;
  reg [STATUS_W-1:0] e_status;
  reg [31:0] e_cfg;
  reg [TAPS_W-1:0] e_taps;
  reg [31:0] e_sec;
  reg [SEC_POS_W-1:0] e_pilot_off;
  reg [SEC_POS_W-1:0] e_data_off;
  reg [SEC_POS_W-1:0] e_pilot_red;
  reg [SEC_POS_W-1:0] e_data_red;
  reg e_polarity;
  reg e_wipe;
  reg e_long;
  reg [LADDER_W-1:0] e_warm_ladder;
  reg e_warm_en;

  always @(*) begin
    e_carr_rate = p_carr_rate[rd_slot];
    e_code_rate = p_code_rate[rd_slot];
    e_status = p_status[rd_slot];
    e_cfg = p_cfg[rd_slot];
    e_taps = p_taps[rd_slot];
    e_sec = p_sec[rd_slot];
    e_pilot_off = p_pilot_off[rd_slot];
    e_data_off = p_data_off[rd_slot];
    e_pilot_red = p_pilot_red[rd_slot];
    e_data_red = p_data_red[rd_slot];
    e_polarity = p_polarity[rd_slot];
    e_wipe = p_wipe[rd_slot];
    e_long = p_long[rd_slot];
    e_warm_ladder = p_warm_ladder[rd_slot];
    e_warm_en = p_warm_en[rd_slot];

    // Loop update: rates and status at its sample, stage fields at a pilot dump
    if (s0_held) begin
      e_carr_rate = rd_held_carr_rate;
      e_code_rate = rd_held_code_rate;
      e_status = rd_held_status;
    end
    if (s0_stage) begin
      e_pilot_off = rd_held_pilot_off;
      e_data_off = rd_held_data_off;
      e_pilot_red = rd_held_pilot_off_red;
      e_data_red = rd_held_data_off_red;
      e_polarity = rd_held_polarity;
      e_wipe = rd_held_wipe;
      e_long = rd_held_long;
    end

    // Commit and restart copy the committable part; the code definition stays
    if (s0_commit || s0_restart) begin
      e_cfg  = (rd_stg_cfg & ~CODE_DEF_MASK) | (e_cfg & CODE_DEF_MASK);
      e_taps = rd_stg_taps;
    end

    // Start and restart load rates and warm fields
    if (s0_reload) begin
      e_carr_rate = rd_stg_carr_rate;
      e_code_rate = rd_stg_code_rate;
      e_status = {STATUS_W{1'b0}};
      e_pilot_off = s0_warm ? rd_stg_warm[WARM_PILOT_OFF_LSB+:SEC_POS_W] : {SEC_POS_W{1'b0}};
      e_data_off = s0_warm ? rd_stg_warm[WARM_DATA_OFF_LSB+:SEC_POS_W] : {SEC_POS_W{1'b0}};
      e_pilot_red = s0_warm ? rd_stg_pilot_off_red : {SEC_POS_W{1'b0}};
      e_data_red = s0_warm ? rd_stg_data_off_red : {SEC_POS_W{1'b0}};
      e_polarity = s0_warm && rd_stg_warm[WARM_POLARITY];
      e_wipe = s0_warm && rd_stg_warm[WARM_WIPE];
      e_long = s0_warm && rd_stg_warm[WARM_LONG];
      e_warm_ladder = s0_warm ? rd_stg_warm[WARM_LADDER_LSB+:LADDER_W] : {LADDER_W{1'b0}};
      e_warm_en = s0_warm;
    end
    if (s0_start) begin
      e_cfg  = rd_stg_cfg;
      e_taps = rd_stg_taps;
      e_sec  = rd_stg_sec;
    end
  end

  // Stage 0 to 1 registers
  reg s1_valid;
  reg s1_active;
  reg s1_start;
  reg s1_clear;
  reg [SLOT_W-1:0] s1_slot;
  reg [CH_STATE_W-1:0] s1_state;
  reg [GEN_W-1:0] s1_gen;
  reg s1_epoch;
  reg [SAMPLE_COUNT_W-1:0] s1_sample_next;
  reg [CS_W-1:0] s1_si;
  reg [CS_W-1:0] s1_sq;
  reg s1_blank;
  reg [CARR_PHASE_W-1:0] s1_phase;
  reg [CARR_CYCLES_W-1:0] s1_cycles;
  reg [CODE_FRAC_W-1:0] s1_frac;
  reg [CARR_RATE_W-1:0] s1_carr_rate;
  reg [CODE_RATE_W-1:0] s1_code_rate;
  reg [STATUS_W-1:0] s1_status;
  reg [TAPS_W-1:0] s1_taps;
  reg [SEC_LEN_W-1:0] s1_pilot_len_field;
  reg [SEC_LEN_W-1:0] s1_data_len_field;
  reg [SEC_POS_W-1:0] s1_pilot_red;
  reg [SEC_POS_W-1:0] s1_data_red;
  reg [SEC_POS_W-1:0] s1_pilot_free;
  reg [SEC_POS_W-1:0] s1_data_free;
  reg [INT_LEN_W-1:0] s1_pilot_count;
  reg [INT_LEN_W-1:0] s1_data_count;
  reg s1_first;

  wire [INPUT_SEL_W-1:0] s0_input = e_cfg[CFG_INPUT_LSB+:INPUT_SEL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s1_active <= 1'b0;
    end else begin
      s1_valid  <= r_valid;
      s1_active <= r_valid && s0_active;
    end
  end

  always @(posedge clk) begin
    s1_start <= s0_start;
    s1_clear <= s0_clear;
    s1_slot <= rd_slot;
    s1_state <= s0_active ? CH_ACTIVE : rd_state;
    s1_gen <= s0_restart ? rd_gen + 1'b1 : rd_gen;
    s1_epoch <= proc_epoch;
    s1_sample_next <= proc_sample_next;
    s1_si <= proc_i[CS_W*s0_input+:CS_W];
    s1_sq <= proc_q[CS_W*s0_input+:CS_W];
    s1_blank <= proc_blank[s0_input];
    s1_phase <= s0_start ? {rd_stg_phase, 16'd0} : p_phase[rd_slot];
    s1_cycles <= s0_start ? {CARR_CYCLES_W{1'b0}} : p_cycles[rd_slot];
    s1_frac <= s0_start ? rd_stg_frac : p_frac[rd_slot];
    s1_carr_rate <= e_carr_rate;
    s1_code_rate <= e_code_rate;
    s1_status <= e_status;
    s1_taps <= e_taps;
    s1_pilot_len_field <= e_sec[SEC_PILOT_LEN_LSB+:SEC_LEN_W];
    s1_data_len_field <= e_sec[SEC_DATA_LEN_LSB+:SEC_LEN_W];
    s1_pilot_red <= e_pilot_red;
    s1_data_red <= e_data_red;
    s1_pilot_free <= s0_start ? {SEC_POS_W{1'b0}} : p_pilot_free[rd_slot];
    s1_data_free <= s0_start ? {SEC_POS_W{1'b0}} : p_data_free[rd_slot];
    s1_pilot_count <= s0_clear ? {INT_LEN_W{1'b0}} : p_pilot_count[rd_slot];
    s1_data_count <= s0_clear ? {INT_LEN_W{1'b0}} : p_data_count[rd_slot];
    s1_first <= s0_reload || p_first[rd_slot];
  end

  // Stage 1: positions, code advance, carrier low half, wipe-off, tap chips
  wire [SEC_LEN_W-1:0] s1_pilot_len = sec_length(s1_pilot_len_field);
  wire [SEC_LEN_W-1:0] s1_data_len = sec_length(s1_data_len_field);
  wire [SEC_LEN_W-1:0] s1_pilot_sum = {1'b0, s1_pilot_free} + {1'b0, s1_pilot_red};
  wire [SEC_LEN_W-1:0] s1_data_sum = {1'b0, s1_data_free} + {1'b0, s1_data_red};
  wire [SEC_POS_W-1:0] s1_pilot_wrap = s1_pilot_sum[SEC_POS_W-1:0] - s1_pilot_len[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] s1_data_wrap = s1_data_sum[SEC_POS_W-1:0] - s1_data_len[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] s1_pilot_eff = (s1_pilot_sum >= s1_pilot_len) ?
      s1_pilot_wrap : s1_pilot_sum[SEC_POS_W-1:0];
  wire [SEC_POS_W-1:0] s1_data_eff = (s1_data_sum >= s1_data_len) ?
      s1_data_wrap : s1_data_sum[SEC_POS_W-1:0];

  wire [CODE_RATE_W-1:0] s1_rate_sat = s1_code_rate[CODE_RATE_W-1] ? CODE_RATE_MAX : s1_code_rate;
  wire [CODE_FRAC_W+1:0] s1_code_sum = {2'b00, s1_frac} + {s1_rate_sat, 2'b00};
  wire [24:0] s1_phase_low = {1'b0, s1_phase[23:0]} + {1'b0, s1_carr_rate[23:0]};

  wire [LO_AMP_W-1:0] s1_lo_cos;
  wire [LO_AMP_W-1:0] s1_lo_sin;

  jnd_engine_lo u_lo (
      .lo_index(s1_phase[CARR_PHASE_W-1-:LO_INDEX_W]),
      .lo_cos  (s1_lo_cos),
      .lo_sin  (s1_lo_sin)
  );

  wire signed [WIPE_W-1:0] s1_si_cos = $signed(s1_si) * $signed(s1_lo_cos);
  wire signed [WIPE_W-1:0] s1_sq_sin = $signed(s1_sq) * $signed(s1_lo_sin);
  wire signed [WIPE_W-1:0] s1_sq_cos = $signed(s1_sq) * $signed(s1_lo_cos);
  wire signed [WIPE_W-1:0] s1_si_sin = $signed(s1_si) * $signed(s1_lo_sin);
  wire [WIPE_W-1:0] s1_wipe_i = s1_blank ? {WIPE_W{1'b0}} : s1_si_cos + s1_sq_sin;
  wire [WIPE_W-1:0] s1_wipe_q = s1_blank ? {WIPE_W{1'b0}} : s1_sq_cos - s1_si_sin;

  // Tap t: window index floor((f[31:26] + offset)/64) + 2 and half-chip bit
  reg [3*NUM_TAPS-1:0] s1_tap_index;
  reg [NUM_TAPS-1:0] s1_tap_half;
  // Only the chip and half-chip bits of the sum are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [8:0] s1_tap_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  integer tap;

  always @(*) begin
    s1_tap_index = {3 * NUM_TAPS{1'b0}};
    s1_tap_half  = {NUM_TAPS{1'b0}};
    s1_tap_sum   = 9'd0;
    for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin
      s1_tap_sum = {3'b000, s1_frac[CODE_FRAC_W-1-:TAP_FRAC_W]} +
          {s1_taps[TAP_OFF_W*tap+TAP_OFF_W-1], s1_taps[TAP_OFF_W*tap+:TAP_OFF_W]};
      s1_tap_index[3*tap+:3] = s1_tap_sum[8:6] + 3'd2;
      s1_tap_half[tap] = s1_tap_sum[5];
    end
  end

  // Stage 1 to 2 registers
  reg s2_valid;
  reg s2_active;
  reg s2_start;
  reg s2_clear;
  reg [SLOT_W-1:0] s2_slot;
  reg [CH_STATE_W-1:0] s2_state;
  reg [GEN_W-1:0] s2_gen;
  reg s2_epoch;
  reg [SAMPLE_COUNT_W-1:0] s2_sample_next;
  reg s2_blank;
  reg [CARR_PHASE_W-1:0] s2_phase;
  reg [CARR_CYCLES_W-1:0] s2_cycles;
  reg [CARR_CYCLES_W-1:0] s2_cycles_up;
  reg [CARR_CYCLES_W-1:0] s2_cycles_down;
  reg [CODE_FRAC_W-1:0] s2_frac;
  reg [CARR_RATE_W-1:0] s2_carr_rate;
  reg [CODE_RATE_W-1:0] s2_code_rate;
  reg [STATUS_W-1:0] s2_status;
  reg [1:0] s2_advance;
  reg [CODE_FRAC_W-1:0] s2_frac_next;
  reg [23:0] s2_phase_low;
  reg s2_phase_carry;
  reg [WIPE_W-1:0] s2_wipe_i;
  reg [WIPE_W-1:0] s2_wipe_q;
  reg [3*NUM_TAPS-1:0] s2_tap_index;
  reg [NUM_TAPS-1:0] s2_tap_half;
  reg [SEC_POS_W-1:0] s2_pilot_eff;
  reg [SEC_POS_W-1:0] s2_data_eff;
  reg [SEC_LEN_W-1:0] s2_pilot_len;
  reg [SEC_LEN_W-1:0] s2_data_len;
  reg [SEC_POS_W-1:0] s2_pilot_free;
  reg [SEC_POS_W-1:0] s2_data_free;
  reg [INT_LEN_W-1:0] s2_pilot_count;
  reg [INT_LEN_W-1:0] s2_data_count;
  reg s2_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_active <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_active <= s1_active;
    end
  end

  always @(posedge clk) begin
    s2_start <= s1_start;
    s2_clear <= s1_clear;
    s2_slot <= s1_slot;
    s2_state <= s1_state;
    s2_gen <= s1_gen;
    s2_epoch <= s1_epoch;
    s2_sample_next <= s1_sample_next;
    s2_blank <= s1_blank;
    s2_phase <= s1_phase;
    s2_cycles <= s1_cycles;
    s2_cycles_up <= s1_cycles + 1'b1;
    s2_cycles_down <= s1_cycles - 1'b1;
    s2_frac <= s1_frac;
    s2_carr_rate <= s1_carr_rate;
    s2_code_rate <= s1_code_rate;
    s2_status <= s1_status;
    s2_advance <= s1_code_sum[CODE_FRAC_W+1:CODE_FRAC_W];
    s2_frac_next <= s1_code_sum[CODE_FRAC_W-1:0];
    s2_phase_low <= s1_phase_low[23:0];
    s2_phase_carry <= s1_phase_low[24];
    s2_wipe_i <= s1_wipe_i;
    s2_wipe_q <= s1_wipe_q;
    s2_tap_index <= s1_tap_index;
    s2_tap_half <= s1_tap_half;
    s2_pilot_eff <= s1_pilot_eff;
    s2_data_eff <= s1_data_eff;
    s2_pilot_len <= s1_pilot_len;
    s2_data_len <= s1_data_len;
    s2_pilot_free <= s1_pilot_free;
    s2_data_free <= s1_data_free;
    s2_pilot_count <= s1_pilot_count;
    s2_data_count <= s1_data_count;
    s2_first <= s1_first;
  end

  // Stage 2: code generator operation, carrier high half, next positions
  assign cg_op_valid = s2_active;
  assign cg_op_slot = s2_slot;
  assign cg_op_first = s2_start;
  assign cg_op_advance = s2_advance;
  assign cg_op_pilot_pos = s2_pilot_eff;
  assign cg_op_data_pos = s2_data_eff;

  wire [24:0] s2_phase_high = {1'b0, s2_phase[47:24]} + {1'b0, s2_carr_rate[47:24]} +
      {24'd0, s2_phase_carry};
  wire [SEC_LEN_W-1:0] s2_pilot_free_inc = {1'b0, s2_pilot_free} + 1'b1;
  wire [SEC_LEN_W-1:0] s2_data_free_inc = {1'b0, s2_data_free} + 1'b1;
  wire [SEC_LEN_W-1:0] s2_pilot_eff_inc = {1'b0, s2_pilot_eff} + 1'b1;
  wire [SEC_LEN_W-1:0] s2_data_eff_inc = {1'b0, s2_data_eff} + 1'b1;

  // Stage 2 to 3 registers
  reg s3_valid;
  reg s3_active;
  reg s3_clear;
  reg [SLOT_W-1:0] s3_slot;
  reg [CH_STATE_W-1:0] s3_state;
  reg [GEN_W-1:0] s3_gen;
  reg s3_epoch;
  reg [SAMPLE_COUNT_W-1:0] s3_sample_next;
  reg s3_blank;
  reg [CARR_PHASE_W-1:0] s3_phase;
  reg [CARR_CYCLES_W-1:0] s3_cycles;
  reg [CARR_CYCLES_W-1:0] s3_cycles_step;
  reg [CODE_FRAC_W-1:0] s3_frac;
  reg [CARR_RATE_W-1:0] s3_carr_rate;
  reg [CODE_RATE_W-1:0] s3_code_rate;
  reg [STATUS_W-1:0] s3_status;
  reg [CARR_PHASE_W-1:0] s3_phase_next;
  reg s3_phase_carry;
  reg [WIPE_W-1:0] s3_wipe_i;
  reg [WIPE_W-1:0] s3_wipe_q;
  reg [3*NUM_TAPS-1:0] s3_tap_index;
  reg [NUM_TAPS-1:0] s3_tap_half;
  reg [SEC_POS_W-1:0] s3_pilot_eff;
  reg [SEC_POS_W-1:0] s3_data_eff;
  reg [SEC_POS_W-1:0] s3_pilot_eff_next;
  reg [SEC_POS_W-1:0] s3_data_eff_next;
  reg [SEC_POS_W-1:0] s3_pilot_free_next;
  reg [SEC_POS_W-1:0] s3_data_free_next;
  reg [SEC_POS_W-1:0] s3_pilot_free;
  reg [SEC_POS_W-1:0] s3_data_free;
  reg [INT_LEN_W-1:0] s3_pilot_count;
  reg [INT_LEN_W-1:0] s3_data_count;
  reg s3_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_active <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_active <= s2_active;
    end
  end

  always @(posedge clk) begin
    s3_clear <= s2_clear;
    s3_slot <= s2_slot;
    s3_state <= s2_state;
    s3_gen <= s2_gen;
    s3_epoch <= s2_epoch;
    s3_sample_next <= s2_sample_next;
    s3_blank <= s2_blank;
    s3_phase <= s2_phase;
    s3_cycles <= s2_cycles;
    s3_cycles_step <= s2_carr_rate[CARR_RATE_W-1] ? s2_cycles_down : s2_cycles_up;
    s3_frac <= s2_frac;
    s3_carr_rate <= s2_carr_rate;
    s3_code_rate <= s2_code_rate;
    s3_status <= s2_status;
    s3_phase_next <= {s2_phase_high[23:0], s2_phase_low};
    s3_phase_carry <= s2_phase_high[24];
    s3_wipe_i <= s2_wipe_i;
    s3_wipe_q <= s2_wipe_q;
    s3_tap_index <= s2_tap_index;
    s3_tap_half <= s2_tap_half;
    s3_pilot_eff <= s2_pilot_eff;
    s3_data_eff <= s2_data_eff;
    s3_pilot_eff_next <= (s2_pilot_eff_inc == s2_pilot_len) ? {SEC_POS_W{1'b0}} :
        s2_pilot_eff_inc[SEC_POS_W-1:0];
    s3_data_eff_next <= (s2_data_eff_inc == s2_data_len) ? {SEC_POS_W{1'b0}} :
        s2_data_eff_inc[SEC_POS_W-1:0];
    s3_pilot_free_next <= (s2_pilot_free_inc == s2_pilot_len) ? {SEC_POS_W{1'b0}} :
        s2_pilot_free_inc[SEC_POS_W-1:0];
    s3_data_free_next <= (s2_data_free_inc == s2_data_len) ? {SEC_POS_W{1'b0}} :
        s2_data_free_inc[SEC_POS_W-1:0];
    s3_pilot_free <= s2_pilot_free;
    s3_data_free <= s2_data_free;
    s3_pilot_count <= s2_pilot_count;
    s3_data_count <= s2_data_count;
    s3_first <= s2_first;
  end

  // Stage 3: carrier cycles count wraps in the direction of the rate
  wire s3_rate_negative = s3_carr_rate[CARR_RATE_W-1];
  wire s3_wrap = s3_rate_negative ? !s3_phase_carry : s3_phase_carry;

  // Stage 3 to 4 registers
  reg s4_valid;
  reg s4_active;
  reg s4_clear;
  reg [SLOT_W-1:0] s4_slot;
  reg [CH_STATE_W-1:0] s4_state;
  reg [GEN_W-1:0] s4_gen;
  reg s4_epoch;
  reg [SAMPLE_COUNT_W-1:0] s4_sample_next;
  reg s4_blank;
  reg [CARR_PHASE_W-1:0] s4_phase;
  reg [CARR_CYCLES_W-1:0] s4_cycles;
  reg [CODE_FRAC_W-1:0] s4_frac;
  reg [CARR_RATE_W-1:0] s4_carr_rate;
  reg [CODE_RATE_W-1:0] s4_code_rate;
  reg [STATUS_W-1:0] s4_status;
  reg [CARR_CYCLES_W-1:0] s4_cycles_next;
  reg [WIPE_W-1:0] s4_wipe_i;
  reg [WIPE_W-1:0] s4_wipe_q;
  reg [3*NUM_TAPS-1:0] s4_tap_index;
  reg [NUM_TAPS-1:0] s4_tap_half;
  reg [SEC_POS_W-1:0] s4_pilot_eff;
  reg [SEC_POS_W-1:0] s4_data_eff;
  reg [SEC_POS_W-1:0] s4_pilot_eff_next;
  reg [SEC_POS_W-1:0] s4_data_eff_next;
  reg [SEC_POS_W-1:0] s4_pilot_free_next;
  reg [SEC_POS_W-1:0] s4_data_free_next;
  reg [SEC_POS_W-1:0] s4_pilot_free;
  reg [SEC_POS_W-1:0] s4_data_free;
  reg [INT_LEN_W-1:0] s4_pilot_count;
  reg [INT_LEN_W-1:0] s4_data_count;
  reg s4_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid  <= 1'b0;
      s4_active <= 1'b0;
    end else begin
      s4_valid  <= s3_valid;
      s4_active <= s3_active;
    end
  end

  always @(posedge clk) begin
    s4_clear <= s3_clear;
    s4_slot <= s3_slot;
    s4_state <= s3_state;
    s4_gen <= s3_gen;
    s4_epoch <= s3_epoch;
    s4_sample_next <= s3_sample_next;
    s4_blank <= s3_blank;
    s4_phase <= s3_phase;
    s4_cycles <= s3_cycles;
    s4_frac <= s3_frac;
    s4_carr_rate <= s3_carr_rate;
    s4_code_rate <= s3_code_rate;
    s4_status <= s3_status;
    s4_cycles_next <= s3_wrap ? s3_cycles_step : s3_cycles;
    s4_wipe_i <= s3_wipe_i;
    s4_wipe_q <= s3_wipe_q;
    s4_tap_index <= s3_tap_index;
    s4_tap_half <= s3_tap_half;
    s4_pilot_eff <= s3_pilot_eff;
    s4_data_eff <= s3_data_eff;
    s4_pilot_eff_next <= s3_pilot_eff_next;
    s4_data_eff_next <= s3_data_eff_next;
    s4_pilot_free_next <= s3_pilot_free_next;
    s4_data_free_next <= s3_data_free_next;
    s4_pilot_free <= s3_pilot_free;
    s4_data_free <= s3_data_free;
    s4_pilot_count <= s3_pilot_count;
    s4_data_count <= s3_data_count;
    s4_first <= s3_first;
  end

  // Stage 4: chip values from the window, integration ends, capture
  wire [31:0] s4_cfg = p_cfg[s4_slot];
  wire s4_pilot_boc = s4_cfg[CFG_PILOT_BOC];
  wire s4_data_boc = s4_cfg[CFG_DATA_BOC];
  wire s4_pilot_sec_neg = p_wipe[s4_slot] && (cg_sec_pilot ^ p_polarity[s4_slot]);
  wire s4_data_sec_neg = p_wipe[s4_slot] && (cg_sec_data ^ p_polarity[s4_slot]);
  wire s4_long = p_long[s4_slot];
  wire [INT_LEN_W-1:0] s4_pilot_int = int_length(s4_long, s4_cfg[CFG_PILOT_LEN_LSB+:INT_LEN_W]);
  wire [INT_LEN_W-1:0] s4_data_int = int_length(s4_long, s4_cfg[CFG_DATA_LEN_LSB+:INT_LEN_W]);

  // Chip value per accumulator: 0 for a chip before the start, else the sign
  reg [NUM_ACC-1:0] s4_chip_zero;
  reg [NUM_ACC-1:0] s4_chip_neg;
  reg [2:0] s4_index;

  // Indexes 5 to 7 cannot occur; they read as chips before the start
  wire [7:0] s4_window = {3'b000, cg_win_pilot};
  wire [7:0] s4_window_valid = {3'b000, cg_win_pilot_valid};

  always @(*) begin
    for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin
      s4_index = s4_tap_index[3*tap+:3];
      s4_chip_zero[tap] = !s4_window_valid[s4_index];
      s4_chip_neg[tap] = s4_window[s4_index] ^ (s4_pilot_boc && s4_tap_half[tap]) ^
          s4_pilot_sec_neg;
    end
    s4_index = 3'd2;
    s4_chip_zero[ACC_DATA_PROMPT] = !cg_win_data_valid[2];
    s4_chip_neg[ACC_DATA_PROMPT] = cg_win_data[2] ^ (s4_data_boc && s4_frac[CODE_FRAC_W-1]) ^
        s4_data_sec_neg;
    s4_chip_zero[ACC_PILOT_PROMPT] = !cg_win_pilot_valid[2];
    s4_chip_neg[ACC_PILOT_PROMPT] = cg_win_pilot[2] ^ (s4_pilot_boc && s4_frac[CODE_FRAC_W-1]) ^
        s4_pilot_sec_neg;
  end

  wire [INT_LEN_W-1:0] s4_pilot_count_inc = s4_pilot_count + 1'b1;
  wire [INT_LEN_W-1:0] s4_data_count_inc = s4_data_count + 1'b1;
  wire s4_new_epoch = s4_active && cg_epoch;
  wire s4_pilot_done = s4_new_epoch &&
      ((s4_pilot_count_inc >= s4_pilot_int) || (s4_pilot_eff_next == {SEC_POS_W{1'b0}}));
  wire s4_data_done = s4_new_epoch &&
      ((s4_data_count_inc >= s4_data_int) || (s4_data_eff_next == {SEC_POS_W{1'b0}}));
  wire s4_data_full = s4_data_done && (s4_data_count_inc == s4_data_int);

  // Capture on the epoch sample; a channel that is not active shows generation and state only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_wr_valid <= 1'b0;
    end else begin
      cap_wr_valid <= s4_valid && s4_epoch;
    end
  end

  always @(posedge clk) begin
    cap_wr_slot <= s4_slot;
    cap_wr_data <= {MC_W{1'b0}};
    cap_wr_data[MC_GEN_LSB+:GEN_W] <= s4_gen;
    cap_wr_data[MC_STATE_LSB+:CH_STATE_W] <= s4_state;
    if (s4_active) begin
      cap_wr_data[MC_FRAC_LSB+:CODE_FRAC_W] <= s4_frac;
      cap_wr_data[MC_CHIP_LSB+:CHIP_W] <= cg_chip;
      cap_wr_data[MC_POS_LSB+:SEC_POS_W] <= s4_pilot_eff;
      cap_wr_data[MC_PHASE_LSB+:CARR_PHASE_W] <= s4_phase;
      cap_wr_data[MC_CYCLES_LSB+:CARR_CYCLES_W] <= s4_cycles;
      cap_wr_data[MC_CODE_RATE_LSB+:CODE_RATE_W] <= s4_code_rate;
      cap_wr_data[MC_CARR_RATE_LSB+:CARR_RATE_W] <= s4_carr_rate;
      cap_wr_data[MC_STATUS_LSB+:STATUS_W] <= s4_status;
    end
  end

  // The slot's accumulators are read a stage early, which keeps the 8:1 mux
  // out of the add, and those that completed on the last sample start from zero
  // here rather than being cleared on their way back.
  wire s4_pilot_fresh = s4_clear || p_pilot_dump[s4_slot];
  wire s4_data_fresh = s4_clear || p_data_dump[s4_slot];
  wire [NUM_ACC-1:0] s4_fresh = {s4_pilot_fresh, s4_data_fresh, {NUM_TAPS{s4_pilot_fresh}}};
  reg [ACCS_W-1:0] s4_acc_base;
  reg [NUM_ACC-1:0] s4_sat_base;

  always @(*) begin
    s4_acc_base = p_acc[s4_slot];
    s4_sat_base = p_sat[s4_slot] & ~s4_fresh;
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      if (s4_fresh[acc]) begin
        s4_acc_base[2*ACC_W*acc+:2*ACC_W] = {2 * ACC_W{1'b0}};
      end
    end
  end

  // Wipe-off products times the chip values, one signed value per accumulator rail
  wire [WIPE_W-1:0] s4_wipe_i_neg = -s4_wipe_i;
  wire [WIPE_W-1:0] s4_wipe_q_neg = -s4_wipe_q;
  reg [NUM_ACC*WIPE_W-1:0] s4_value_i;
  reg [NUM_ACC*WIPE_W-1:0] s4_value_q;

  always @(*) begin
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      if (s4_chip_zero[acc]) begin
        s4_value_i[WIPE_W*acc+:WIPE_W] = {WIPE_W{1'b0}};
        s4_value_q[WIPE_W*acc+:WIPE_W] = {WIPE_W{1'b0}};
      end else if (s4_chip_neg[acc]) begin
        s4_value_i[WIPE_W*acc+:WIPE_W] = s4_wipe_i_neg;
        s4_value_q[WIPE_W*acc+:WIPE_W] = s4_wipe_q_neg;
      end else begin
        s4_value_i[WIPE_W*acc+:WIPE_W] = s4_wipe_i;
        s4_value_q[WIPE_W*acc+:WIPE_W] = s4_wipe_q;
      end
    end
  end

  // Accumulator bases split for a carry-select add: an 11-bit value moves the
  // upper 21 bits by -1, 0 or +1 only, so both neighbours and the limit flags
  // are prepared here and stage 5 keeps just the 11-bit add.
  localparam integer RAILS = 2 * NUM_ACC;
  localparam integer HIGH_W = ACC_W - WIPE_W;
  localparam [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};
  reg [RAILS*WIPE_W-1:0] s4_base_low;
  reg [RAILS*HIGH_W-1:0] s4_base_high;
  reg [RAILS*HIGH_W-1:0] s4_base_inc;
  reg [RAILS*HIGH_W-1:0] s4_base_dec;
  reg [RAILS-1:0] s4_base_max;
  reg [RAILS-1:0] s4_base_min;
  reg [HIGH_W-1:0] s4_high;
  integer rail;

  always @(*) begin
    s4_high = {HIGH_W{1'b0}};
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      s4_high = s4_acc_base[ACC_W*rail+WIPE_W+:HIGH_W];
      s4_base_low[WIPE_W*rail+:WIPE_W] = s4_acc_base[ACC_W*rail+:WIPE_W];
      s4_base_high[HIGH_W*rail+:HIGH_W] = s4_high;
      s4_base_inc[HIGH_W*rail+:HIGH_W] = s4_high + 1'b1;
      s4_base_dec[HIGH_W*rail+:HIGH_W] = s4_high - 1'b1;
      s4_base_max[rail] = (s4_high == HIGH_MAX);
      s4_base_min[rail] = (s4_high == HIGH_MIN);
    end
  end

  // Stage 4 to 5 registers
  reg s5_active;
  reg [SLOT_W-1:0] s5_slot;
  reg [GEN_W-1:0] s5_gen;
  reg [SAMPLE_COUNT_W-1:0] s5_sample_next;
  reg s5_blank;
  reg [NUM_ACC*WIPE_W-1:0] s5_value_i;
  reg [NUM_ACC*WIPE_W-1:0] s5_value_q;
  reg s5_pilot_done;
  reg s5_data_done;
  reg s5_data_full;
  reg [SEC_POS_W-1:0] s5_pilot_pos;
  reg [SEC_POS_W-1:0] s5_data_pos;
  reg [INT_LEN_W-1:0] s5_pilot_int;
  reg [INT_LEN_W-1:0] s5_data_int;
  reg s5_first;
  reg [RAILS*WIPE_W-1:0] s5_base_low;
  reg [RAILS*HIGH_W-1:0] s5_base_high;
  reg [RAILS*HIGH_W-1:0] s5_base_inc;
  reg [RAILS*HIGH_W-1:0] s5_base_dec;
  reg [RAILS-1:0] s5_base_max;
  reg [RAILS-1:0] s5_base_min;
  reg [NUM_ACC-1:0] s5_sat_base;
  reg [BLANK_COUNT_W-1:0] s5_blank_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_active <= 1'b0;
    end else begin
      s5_active <= s4_active;
    end
  end

  always @(posedge clk) begin
    s5_slot <= s4_slot;
    s5_gen <= s4_gen;
    s5_sample_next <= s4_sample_next;
    s5_blank <= s4_blank;
    s5_value_i <= s4_value_i;
    s5_value_q <= s4_value_q;
    s5_pilot_done <= s4_pilot_done;
    s5_data_done <= s4_data_done;
    s5_data_full <= s4_data_full;
    s5_pilot_pos <= s4_pilot_eff;
    s5_data_pos <= s4_data_eff;
    s5_pilot_int <= s4_pilot_int;
    s5_data_int <= s4_data_int;
    s5_first <= s4_first;
    s5_base_low <= s4_base_low;
    s5_base_high <= s4_base_high;
    s5_base_inc <= s4_base_inc;
    s5_base_dec <= s4_base_dec;
    s5_base_max <= s4_base_max;
    s5_base_min <= s4_base_min;
    s5_sat_base <= s4_sat_base;
    s5_blank_base <= s4_pilot_fresh ? {BLANK_COUNT_W{1'b0}} : p_blank[s4_slot];
  end

  // Stage 5: accumulate, saturating at the 32-bit limits
  reg [ACCS_W-1:0] s5_sum;
  reg [NUM_ACC-1:0] s5_overflow;
  reg [RAILS*WIPE_W-1:0] s5_value;
  reg [WIPE_W:0] s5_low;
  reg s5_negative;

  always @(*) begin
    s5_sum = {ACCS_W{1'b0}};
    s5_overflow = {NUM_ACC{1'b0}};
    s5_low = {(WIPE_W + 1) {1'b0}};
    s5_negative = 1'b0;
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      s5_value[WIPE_W*(2*acc)+:WIPE_W]   = s5_value_i[WIPE_W*acc+:WIPE_W];
      s5_value[WIPE_W*(2*acc+1)+:WIPE_W] = s5_value_q[WIPE_W*acc+:WIPE_W];
    end
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      s5_negative = s5_value[WIPE_W*rail+WIPE_W-1];
      s5_low = {1'b0, s5_base_low[WIPE_W*rail+:WIPE_W]} + {1'b0, s5_value[WIPE_W*rail+:WIPE_W]};
      if (!s5_negative && s5_low[WIPE_W] && s5_base_max[rail]) begin
        s5_sum[ACC_W*rail+:ACC_W] = {1'b0, {(ACC_W - 1) {1'b1}}};
        s5_overflow[rail/2] = 1'b1;
      end else if (s5_negative && !s5_low[WIPE_W] && s5_base_min[rail]) begin
        s5_sum[ACC_W*rail+:ACC_W] = {1'b1, {(ACC_W - 1) {1'b0}}};
        s5_overflow[rail/2] = 1'b1;
      end else if (s5_negative == s5_low[WIPE_W]) begin
        s5_sum[ACC_W*rail+:ACC_W] = {s5_base_high[HIGH_W*rail+:HIGH_W], s5_low[WIPE_W-1:0]};
      end else if (s5_low[WIPE_W]) begin
        s5_sum[ACC_W*rail+:ACC_W] = {s5_base_inc[HIGH_W*rail+:HIGH_W], s5_low[WIPE_W-1:0]};
      end else begin
        s5_sum[ACC_W*rail+:ACC_W] = {s5_base_dec[HIGH_W*rail+:HIGH_W], s5_low[WIPE_W-1:0]};
      end
    end
  end

  wire [NUM_ACC-1:0] s5_sat = s5_sat_base | s5_overflow;
  wire [BLANK_COUNT_W-1:0] s5_blank_count = (s5_blank && (s5_blank_base != BLANK_MAX)) ?
      s5_blank_base + 1'b1 : s5_blank_base;

  // Stage 5 to 6 registers
  reg s6_dump;
  reg [SLOT_W-1:0] s6_slot;
  reg [GEN_W-1:0] s6_gen;
  reg [SAMPLE_COUNT_W-1:0] s6_sample_next;
  reg [ACCS_W-1:0] s6_sum;
  reg [NUM_ACC-1:0] s6_sat;
  reg [BLANK_COUNT_W-1:0] s6_blank_count;
  reg s6_pilot_done;
  reg s6_data_done;
  reg s6_data_full;
  reg s6_first;
  reg [SEC_POS_W-1:0] s6_pilot_pos;
  reg [SEC_POS_W-1:0] s6_data_pos;
  reg [INT_LEN_W-1:0] s6_pilot_int;
  reg [INT_LEN_W-1:0] s6_data_int;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_dump <= 1'b0;
    end else begin
      s6_dump <= s5_active && (s5_pilot_done || s5_data_done);
    end
  end

  always @(posedge clk) begin
    s6_slot <= s5_slot;
    s6_gen <= s5_gen;
    s6_sample_next <= s5_sample_next;
    s6_sum <= s5_sum;
    s6_sat <= s5_sat;
    s6_blank_count <= s5_blank_count;
    s6_pilot_done <= s5_pilot_done;
    s6_data_done <= s5_data_done;
    s6_data_full <= s5_data_full;
    s6_first <= s5_first && s5_pilot_done;
    s6_pilot_pos <= s5_pilot_pos;
    s6_data_pos <= s5_data_pos;
    s6_pilot_int <= s5_pilot_int;
    s6_data_int <= s5_data_int;
  end

  // Stage 6: dump record. A stop that takes effect on the dump sample cancels
  // it, and an update that applies on the dump sample gives the rates.
  assign wb_slot = s6_slot;
  wire [DUE_W-1:0] s6_held_age = s6_sample_next[DUE_W-1:0] - wb_held_due_lo;
  wire s6_held_due = wb_held_valid && !s6_held_age[DUE_W-1];
  wire s6_stopped = (wb_state != CH_ACTIVE) ||
      (wb_stop_pending && (wb_stop_sample_lo == s6_sample_next[DUE_W-1:0]));
  wire s6_post = s6_dump && !s6_stopped;

  reg [DR_W-1:0] s6_record;

  always @(*) begin
    s6_record = {DR_W{1'b0}};
    s6_record[DR_ACC_LSB+:DR_ACC_W] = s6_sum;
    s6_record[DR_SAMPLE_LSB+:SAMPLE_COUNT_W] = s6_sample_next;
    s6_record[DR_GEN_LSB+:GEN_W] = s6_gen;
    s6_record[DR_PILOT_DONE] = s6_pilot_done;
    s6_record[DR_DATA_DONE] = s6_data_done;
    s6_record[DR_DATA_FULL] = s6_data_full;
    s6_record[DR_FIRST] = s6_first;
    s6_record[DR_BLANK_LSB+:BLANK_COUNT_W] = s6_blank_count;
    s6_record[DR_SAT_LSB+:NUM_ACC] = s6_sat;
    s6_record[DR_PILOT_POS_LSB+:SEC_POS_W] = s6_pilot_pos;
    s6_record[DR_DATA_POS_LSB+:SEC_POS_W] = s6_data_pos;
    s6_record[DR_PILOT_LEN_LSB+:INT_LEN_W] = s6_pilot_int;
    s6_record[DR_DATA_LEN_LSB+:INT_LEN_W] = s6_data_int;
    s6_record[DR_WIPE] = p_wipe[s6_slot];
    s6_record[DR_LONG] = p_long[s6_slot];
    s6_record[DR_POLARITY] = p_polarity[s6_slot];
    s6_record[DR_PROFILE_LSB+:PROFILE_W] = p_cfg[s6_slot][CFG_PROFILE_LSB+:PROFILE_W];
    s6_record[DR_CARR_RATE_LSB+:CARR_RATE_W] = s6_held_due ? wb_held_carr_rate :
        p_carr_rate[s6_slot];
    s6_record[DR_CODE_RATE_LSB+:CODE_RATE_W] = s6_held_due ? wb_held_code_rate :
        p_code_rate[s6_slot];
    s6_record[DR_PILOT_OFF_LSB+:SEC_POS_W] = p_pilot_off[s6_slot];
    s6_record[DR_DATA_OFF_LSB+:SEC_POS_W] = p_data_off[s6_slot];
    s6_record[DR_WARM_LADDER_LSB+:LADDER_W] = p_warm_ladder[s6_slot];
    s6_record[DR_WARM] = p_warm_en[s6_slot];
    s6_record[DR_CHANNEL_LSB+:CHANNEL_W] = {ENGINE_ID, s6_slot};
    s6_record[DR_CFG_LSB+:32] = p_cfg[s6_slot];
    s6_record[DR_SEC_LSB+:32] = p_sec[s6_slot];
  end

  // The record is registered once more before the mailbox RAM, whose write
  // pins need most of a cycle of setup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbox_wr_valid <= 1'b0;
    end else begin
      mbox_wr_valid <= s6_post;
    end
  end

  always @(posedge clk) begin
    mbox_wr_slot <= s6_slot;
    mbox_wr_data <= s6_record;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_post_valid <= 1'b0;
      eng_sat <= 1'b0;
    end else begin
      pipe_post_valid <= s6_post && s6_pilot_done;
      eng_sat <= s6_post && (|s6_sat);
    end
  end

  always @(posedge clk) begin
    pipe_post_slot <= s6_slot;
    pipe_post_sample_lo <= s6_sample_next[DUE_W-1:0];
  end

  // State write-back: context fields from stage 0, NCOs and counters later,
  // each in time for the slot's next stage 0 eight cycles on
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_polarity <= {SLOTS_PER_ENGINE{1'b0}};
      p_wipe <= {SLOTS_PER_ENGINE{1'b0}};
      p_long <= {SLOTS_PER_ENGINE{1'b0}};
      p_warm_en <= {SLOTS_PER_ENGINE{1'b0}};
      p_pilot_dump <= {SLOTS_PER_ENGINE{1'b0}};
      p_data_dump <= {SLOTS_PER_ENGINE{1'b0}};
      p_first <= {SLOTS_PER_ENGINE{1'b0}};
      p_first_seen <= {SLOTS_PER_ENGINE{1'b0}};
      for (slot = 0; slot < SLOTS_PER_ENGINE; slot = slot + 1) begin
        p_status[slot]   <= {STATUS_W{1'b0}};
        p_last_sat[slot] <= {NUM_ACC{1'b0}};
      end
    end else begin
      if (r_valid && s0_active) begin
        p_status[rd_slot] <= e_status;
        p_polarity[rd_slot] <= e_polarity;
        p_wipe[rd_slot] <= e_wipe;
        p_long[rd_slot] <= e_long;
        p_warm_en[rd_slot] <= e_warm_en;
        if (s0_reload) begin
          p_first_seen[rd_slot] <= 1'b0;
        end
      end
      if (s4_active) begin
        p_pilot_dump[s4_slot] <= s4_pilot_done;
        p_data_dump[s4_slot]  <= s4_data_done;
      end
      if (s5_active) begin
        p_first[s5_slot] <= s5_first && !s5_pilot_done;
      end
      if (s6_post && s6_pilot_done) begin
        p_last_sat[s6_slot] <= s6_sat;
        if (s6_first) begin
          p_first_seen[s6_slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (r_valid && s0_active) begin
      p_carr_rate[rd_slot] <= e_carr_rate;
      p_code_rate[rd_slot] <= e_code_rate;
      p_cfg[rd_slot] <= e_cfg;
      p_taps[rd_slot] <= e_taps;
      p_sec[rd_slot] <= e_sec;
      p_pilot_off[rd_slot] <= e_pilot_off;
      p_data_off[rd_slot] <= e_data_off;
      p_pilot_red[rd_slot] <= e_pilot_red;
      p_data_red[rd_slot] <= e_data_red;
      p_warm_ladder[rd_slot] <= e_warm_ladder;
    end
    if (s2_active) begin
      p_frac[s2_slot] <= s2_frac_next;
    end
    if (s3_active) begin
      p_phase[s3_slot] <= s3_phase_next;
    end
    if (s4_active) begin
      p_cycles[s4_slot] <= s4_cycles_next;
      p_pilot_free[s4_slot] <= s4_new_epoch ? s4_pilot_free_next : s4_pilot_free;
      p_data_free[s4_slot] <= s4_new_epoch ? s4_data_free_next : s4_data_free;
      p_pilot_count[s4_slot] <= !s4_new_epoch ? s4_pilot_count :
          s4_pilot_done ? {INT_LEN_W{1'b0}} : s4_pilot_count_inc;
      p_data_count[s4_slot] <= !s4_new_epoch ? s4_data_count :
          s4_data_done ? {INT_LEN_W{1'b0}} : s4_data_count_inc;
    end
    if (s5_active) begin
      p_acc[s5_slot]   <= s5_sum;
      p_sat[s5_slot]   <= s5_sat;
      p_blank[s5_slot] <= s5_blank_count;
    end
  end

  // Status words for host reads
  genvar view;
  generate
    for (view = 0; view < SLOTS_PER_ENGINE; view = view + 1) begin : g_view
      assign pipe_status_flat[STATUS_W*view+:STATUS_W] = p_status[view];
      assign pipe_last_dump_flat[9*view+:9] = {p_first_seen[view], 1'b0, p_last_sat[view]};
    end
  endgenerate

endmodule
