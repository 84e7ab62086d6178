// Carrier wipe-off and chip values of a slot. Stage 1 rotates the slot's input
// sample by the local oscillator and finds each tap's place in the code
// generator's five-chip window. Stage 4 takes the chips from the window, with
// BOC and secondary-code signs, and forms one signed value per accumulator.
module jnd_engine_wipe (
    clk,
    eng_input_s0,
    eng_taps_s0,
    eng_proc_i,
    eng_proc_q,
    eng_proc_blank,
    eng_chip_frac_s1,
    eng_lo_index_s1,
    eng_frac_s4,
    eng_ctx_cfg_s4,
    eng_ctx_wipe_s4,
    eng_ctx_polarity_s4,
    cg_win_pilot,
    cg_win_pilot_valid,
    cg_win_data,
    cg_win_data_valid,
    cg_sec_pilot,
    cg_sec_data,
    eng_blank_s5,
    eng_value_i_s5,
    eng_value_q_s5
);

  parameter integer NUM_INPUTS = 6;

  `include "jnd_defs.vh"

  localparam integer TAPS_W = NUM_TAPS * TAP_OFF_W;

  input wire clk;
  input wire [INPUT_SEL_W-1:0] eng_input_s0;
  input wire [TAPS_W-1:0] eng_taps_s0;
  input wire [MAX_INPUTS*CS_W-1:0] eng_proc_i;
  input wire [MAX_INPUTS*CS_W-1:0] eng_proc_q;
  input wire [MAX_INPUTS-1:0] eng_proc_blank;
  input wire [TAP_FRAC_W-1:0] eng_chip_frac_s1;
  input wire [LO_INDEX_W-1:0] eng_lo_index_s1;
  input wire [CODE_FRAC_W-1:0] eng_frac_s4;
  input wire [31:0] eng_ctx_cfg_s4;
  input wire eng_ctx_wipe_s4;
  input wire eng_ctx_polarity_s4;
  input wire [CHIP_WINDOW-1:0] cg_win_pilot;
  input wire [CHIP_WINDOW-1:0] cg_win_pilot_valid;
  // The data prompt reads only the middle of the data window
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CHIP_WINDOW-1:0] cg_win_data;
  input wire [CHIP_WINDOW-1:0] cg_win_data_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cg_sec_pilot;
  input wire cg_sec_data;
  output reg eng_blank_s5;
  output reg [NUM_ACC*WIPE_W-1:0] eng_value_i_s5;
  output reg [NUM_ACC*WIPE_W-1:0] eng_value_q_s5;

  integer acc;
  integer tap;
  integer input_index;

  // Stage 0: input multiplexer. Commands never select an input that the build
  // does not have, and such a select reads as a blanked zero, never as
  // another input.
  reg [CS_W-1:0] eng_si_s0;
  reg [CS_W-1:0] eng_sq_s0;
  reg eng_blank_s0;

  always @(*) begin
    eng_si_s0 = {CS_W{1'b0}};
    eng_sq_s0 = {CS_W{1'b0}};
    eng_blank_s0 = 1'b1;
    for (input_index = 0; input_index < NUM_INPUTS; input_index = input_index + 1) begin
      if (eng_input_s0 == input_index[INPUT_SEL_W-1:0]) begin
        eng_si_s0 = eng_proc_i[CS_W*input_index+:CS_W];
        eng_sq_s0 = eng_proc_q[CS_W*input_index+:CS_W];
        eng_blank_s0 = eng_proc_blank[input_index];
      end
    end
  end

  // Stage 0 to 1: the slot's input and taps
  reg [CS_W-1:0] eng_si_s1;
  reg [CS_W-1:0] eng_sq_s1;
  reg eng_blank_s1;
  reg [TAPS_W-1:0] eng_taps_s1;

  always @(posedge clk) begin
    eng_si_s1 <= eng_si_s0;
    eng_sq_s1 <= eng_sq_s0;
    eng_blank_s1 <= eng_blank_s0;
    eng_taps_s1 <= eng_taps_s0;
  end

  // Stage 1: local oscillator and wipe-off products
  wire [LO_AMP_W-1:0] eng_lo_cos_s1;
  wire [LO_AMP_W-1:0] eng_lo_sin_s1;

  jnd_engine_lo u_lo (
      .lo_index(eng_lo_index_s1),
      .lo_cos  (eng_lo_cos_s1),
      .lo_sin  (eng_lo_sin_s1)
  );

  wire signed [WIPE_W-1:0] eng_si_cos_s1 = $signed(eng_si_s1) * $signed(eng_lo_cos_s1);
  wire signed [WIPE_W-1:0] eng_sq_sin_s1 = $signed(eng_sq_s1) * $signed(eng_lo_sin_s1);
  wire signed [WIPE_W-1:0] eng_sq_cos_s1 = $signed(eng_sq_s1) * $signed(eng_lo_cos_s1);
  wire signed [WIPE_W-1:0] eng_si_sin_s1 = $signed(eng_si_s1) * $signed(eng_lo_sin_s1);
  wire [WIPE_W-1:0] eng_wipe_i_s1 = eng_blank_s1 ? {WIPE_W{1'b0}} : eng_si_cos_s1 + eng_sq_sin_s1;
  wire [WIPE_W-1:0] eng_wipe_q_s1 = eng_blank_s1 ? {WIPE_W{1'b0}} : eng_sq_cos_s1 - eng_si_sin_s1;

  // Tap t: window index floor((f[31:26] + offset)/64) + 2 and half-chip bit
  reg [3*NUM_TAPS-1:0] eng_tap_index_s1;
  reg [NUM_TAPS-1:0] eng_tap_half_s1;
  // Only the chip and half-chip bits of the sum are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [8:0] eng_tap_sum_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    eng_tap_index_s1 = {3 * NUM_TAPS{1'b0}};
    eng_tap_half_s1  = {NUM_TAPS{1'b0}};
    eng_tap_sum_s1   = 9'd0;
    for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin
      eng_tap_sum_s1 = {3'b000, eng_chip_frac_s1} +
          {eng_taps_s1[TAP_OFF_W*tap+TAP_OFF_W-1], eng_taps_s1[TAP_OFF_W*tap+:TAP_OFF_W]};
      eng_tap_index_s1[3*tap+:3] = eng_tap_sum_s1[8:6] + 3'd2;
      eng_tap_half_s1[tap] = eng_tap_sum_s1[5];
    end
  end

  // Stages 2 to 4: products and window indexes wait for the code generator
  reg eng_blank_s2;
  reg [WIPE_W-1:0] eng_wipe_i_s2;
  reg [WIPE_W-1:0] eng_wipe_q_s2;
  reg [3*NUM_TAPS-1:0] eng_tap_index_s2;
  reg [NUM_TAPS-1:0] eng_tap_half_s2;
  reg eng_blank_s3;
  reg [WIPE_W-1:0] eng_wipe_i_s3;
  reg [WIPE_W-1:0] eng_wipe_q_s3;
  reg [3*NUM_TAPS-1:0] eng_tap_index_s3;
  reg [NUM_TAPS-1:0] eng_tap_half_s3;
  reg eng_blank_s4;
  reg [WIPE_W-1:0] eng_wipe_i_s4;
  reg [WIPE_W-1:0] eng_wipe_q_s4;
  reg [3*NUM_TAPS-1:0] eng_tap_index_s4;
  reg [NUM_TAPS-1:0] eng_tap_half_s4;

  always @(posedge clk) begin
    eng_blank_s2 <= eng_blank_s1;
    eng_wipe_i_s2 <= eng_wipe_i_s1;
    eng_wipe_q_s2 <= eng_wipe_q_s1;
    eng_tap_index_s2 <= eng_tap_index_s1;
    eng_tap_half_s2 <= eng_tap_half_s1;
    eng_blank_s3 <= eng_blank_s2;
    eng_wipe_i_s3 <= eng_wipe_i_s2;
    eng_wipe_q_s3 <= eng_wipe_q_s2;
    eng_tap_index_s3 <= eng_tap_index_s2;
    eng_tap_half_s3 <= eng_tap_half_s2;
    eng_blank_s4 <= eng_blank_s3;
    eng_wipe_i_s4 <= eng_wipe_i_s3;
    eng_wipe_q_s4 <= eng_wipe_q_s3;
    eng_tap_index_s4 <= eng_tap_index_s3;
    eng_tap_half_s4 <= eng_tap_half_s3;
  end

  // Stage 4: chip values from the window
  wire eng_pilot_boc_s4 = eng_ctx_cfg_s4[CFG_PILOT_BOC];
  wire eng_data_boc_s4 = eng_ctx_cfg_s4[CFG_DATA_BOC];
  wire eng_pilot_sec_neg_s4 = eng_ctx_wipe_s4 && (cg_sec_pilot ^ eng_ctx_polarity_s4);
  wire eng_data_sec_neg_s4 = eng_ctx_wipe_s4 && (cg_sec_data ^ eng_ctx_polarity_s4);

  // Chip value per accumulator: 0 for a chip before the start, else the sign
  reg [NUM_ACC-1:0] eng_chip_zero_s4;
  reg [NUM_ACC-1:0] eng_chip_neg_s4;
  reg [2:0] eng_index_s4;

  // Indexes 5 to 7 cannot occur; they read as chips before the start
  wire [7:0] eng_window_s4 = {3'b000, cg_win_pilot};
  wire [7:0] eng_window_valid_s4 = {3'b000, cg_win_pilot_valid};

  always @(*) begin
    for (tap = 0; tap < NUM_TAPS; tap = tap + 1) begin
      eng_index_s4 = eng_tap_index_s4[3*tap+:3];
      eng_chip_zero_s4[tap] = !eng_window_valid_s4[eng_index_s4];
      eng_chip_neg_s4[tap] = eng_window_s4[eng_index_s4] ^
          (eng_pilot_boc_s4 && eng_tap_half_s4[tap]) ^ eng_pilot_sec_neg_s4;
    end
    eng_index_s4 = 3'd2;
    eng_chip_zero_s4[ACC_DATA_PROMPT] = !cg_win_data_valid[2];
    eng_chip_neg_s4[ACC_DATA_PROMPT] = cg_win_data[2] ^
        (eng_data_boc_s4 && eng_frac_s4[CODE_FRAC_W-1]) ^ eng_data_sec_neg_s4;
    eng_chip_zero_s4[ACC_PILOT_PROMPT] = !cg_win_pilot_valid[2];
    eng_chip_neg_s4[ACC_PILOT_PROMPT] = cg_win_pilot[2] ^
        (eng_pilot_boc_s4 && eng_frac_s4[CODE_FRAC_W-1]) ^ eng_pilot_sec_neg_s4;
  end

  // Wipe-off products times the chip values, one signed value per accumulator rail
  wire [WIPE_W-1:0] eng_wipe_i_neg_s4 = -eng_wipe_i_s4;
  wire [WIPE_W-1:0] eng_wipe_q_neg_s4 = -eng_wipe_q_s4;
  reg [NUM_ACC*WIPE_W-1:0] eng_value_i_s4;
  reg [NUM_ACC*WIPE_W-1:0] eng_value_q_s4;

  always @(*) begin
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      if (eng_chip_zero_s4[acc]) begin
        eng_value_i_s4[WIPE_W*acc+:WIPE_W] = {WIPE_W{1'b0}};
        eng_value_q_s4[WIPE_W*acc+:WIPE_W] = {WIPE_W{1'b0}};
      end else if (eng_chip_neg_s4[acc]) begin
        eng_value_i_s4[WIPE_W*acc+:WIPE_W] = eng_wipe_i_neg_s4;
        eng_value_q_s4[WIPE_W*acc+:WIPE_W] = eng_wipe_q_neg_s4;
      end else begin
        eng_value_i_s4[WIPE_W*acc+:WIPE_W] = eng_wipe_i_s4;
        eng_value_q_s4[WIPE_W*acc+:WIPE_W] = eng_wipe_q_s4;
      end
    end
  end

  always @(posedge clk) begin
    eng_blank_s5   <= eng_blank_s4;
    eng_value_i_s5 <= eng_value_i_s4;
    eng_value_q_s5 <= eng_value_q_s4;
  end

endmodule
