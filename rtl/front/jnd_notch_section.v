// One section of the adaptive notch: a complex filter with its zero on the
// unit circle at the frequency estimate and its pole at radius 1 - 2^-R on
// the same ray. Each period rotates the state by the current coefficients,
// forms the output, and turns the sign of the gradient into a frequency step
// for the sample after next. The coefficients for the next sample are worked
// out from the frequency in the same period.
module jnd_notch_section (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] notch_step,
    input  wire [ 5:0] sec_in_i,
    input  wire [ 5:0] sec_in_q,
    input  wire        sec_in_flag,
    input  wire        sec_enable,
    input  wire [ 3:0] sec_radius,
    input  wire [ 4:0] sec_step,
    input  wire        sec_freq_load,
    input  wire [31:0] sec_freq_value,
    output wire [ 5:0] sec_out_i,
    output wire [ 5:0] sec_out_q,
    output wire        sec_out_flag,
    output wire [31:0] sec_freq
);

  `include "jnd_defs.vh"
  `include "jnd_notch_table.vh"

  localparam integer PRODUCT_W = NOTCH_COEF_W + NOTCH_STATE_W;
  localparam integer SLICE_W = NOTCH_STATE_W / 3;
  localparam integer NIBBLE_W = SLICE_W / 2;
  localparam integer NIBBLES = 2 * 3;
  localparam integer NIBBLE_PRODUCT_W = NOTCH_COEF_W + NIBBLE_W + 1;
  localparam integer TOP_PRODUCT_W = NOTCH_COEF_W + 2;
  localparam integer PARTIAL_W = NOTCH_COEF_W + SLICE_W + 1;
  localparam integer SLICE_SUM_W = PARTIAL_W + 1;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam integer W_W = SUM_W - NOTCH_COEF_FRAC;
  localparam integer FEED_W = W_W + 1;
  localparam integer ERR_W = W_W + 2;
  localparam integer GRAD_TAP_W = W_W - NOTCH_GRAD_SHIFT;
  localparam integer GRAD_W = CS_W + GRAD_TAP_W;
  localparam integer RESULT_LOW_W = CS_W / 2;
  localparam integer GRAD_HIGH_W = CS_W - RESULT_LOW_W + GRAD_TAP_W;
  localparam integer GRAD_LOW_W = RESULT_LOW_W + 1 + GRAD_TAP_W;
  localparam integer DELTA_PRODUCT_W = NOTCH_RESIDUAL_W + 17;
  localparam integer DELTA_W = 9;
  localparam integer ROT_PRODUCT_W = NOTCH_COEF_W + DELTA_W;

  localparam signed [SUM_W-1:0] SUM_HALF = 1 <<< (NOTCH_COEF_FRAC - 1);
  localparam signed [DELTA_PRODUCT_W-1:0] DELTA_HALF = 1 <<< (NOTCH_DELTA_SHIFT - 1);
  localparam signed [ROT_PRODUCT_W-1:0] ROT_HALF = 1 <<< (NOTCH_COEF_FRAC - 1);
  localparam signed [ERR_W-1:0] OUT_HALF = 1 <<< (NOTCH_STATE_FRAC - 1);
  localparam signed [16:0] TWO_PI = NOTCH_TWO_PI[16:0];
  localparam signed [FEED_W:0] STATE_HIGH = (1 <<< (NOTCH_STATE_W - 1)) - 1;
  localparam signed [FEED_W:0] STATE_LOW = -(1 <<< (NOTCH_STATE_W - 1));
  localparam signed [ERR_W-NOTCH_STATE_FRAC-1:0] OUT_HIGH = (1 <<< (CS_W - 1)) - 1;
  localparam signed [ERR_W-NOTCH_STATE_FRAC-1:0] OUT_LOW = -(1 <<< (CS_W - 1));

  // Steps, by phase of the sample period
  localparam integer PH_INPUT = 0;
  localparam integer PH_STATE = 3;
  localparam integer PH_ROUND = 4;
  localparam integer PH_GRADIENT = 5;
  localparam integer PH_GRADIENT_SUM = 6;
  localparam integer PH_SIGN = 7;
  localparam integer PH_STEP = 0;
  localparam integer PH_DELTA = 1;
  localparam integer PH_DELTA_ROUND = 2;
  localparam integer PH_ROTATE_ROUND = 4;
  localparam integer PH_COEF = 5;
  localparam integer PH_LOAD = 7;

  function signed [NOTCH_STATE_W-1:0] saturate_state;
    input signed [FEED_W:0] value;
    begin
      if (value > STATE_HIGH) begin
        saturate_state = STATE_HIGH[NOTCH_STATE_W-1:0];
      end else if (value < STATE_LOW) begin
        saturate_state = STATE_LOW[NOTCH_STATE_W-1:0];
      end else begin
        saturate_state = value[NOTCH_STATE_W-1:0];
      end
    end
  endfunction


  // The top slice's difference stays below 2^24, so its top bit only repeats the sign
  function signed [SUM_W-1:0] join_slices;
    input signed [SLICE_SUM_W-2:0] top;
    input signed [SLICE_SUM_W-1:0] middle;
    input signed [SLICE_SUM_W-1:0] bottom;
    begin
      join_slices = {top, {(2 * SLICE_W) {1'b0}}}
          + {{(SUM_W - SLICE_SUM_W - SLICE_W) {middle[SLICE_SUM_W-1]}}, middle, {SLICE_W{1'b0}}}
          + {{(SUM_W - SLICE_SUM_W) {bottom[SLICE_SUM_W-1]}}, bottom};
    end
  endfunction

  function signed [ROT_PRODUCT_W-1:0] widen_row;
    input signed [NOTCH_COEF_W-1:0] value;
    begin
      widen_row = {{(ROT_PRODUCT_W - NOTCH_COEF_W) {value[NOTCH_COEF_W-1]}}, value};
    end
  endfunction

  // Two nibble products of one slice, the high one weighted by 2^4
  function signed [PARTIAL_W-1:0] pair;
    input signed [NIBBLE_PRODUCT_W-1:0] high;
    input signed [NIBBLE_PRODUCT_W-1:0] low;
    begin
      pair = $signed({high, {NIBBLE_W{1'b0}}}) +
          $signed({{NIBBLE_W{low[NIBBLE_PRODUCT_W-1]}}, low});
    end
  endfunction

  // The top slice, with the product of the two sign bits weighted by 2^6
  function signed [PARTIAL_W-1:0] pair_top;
    input signed [TOP_PRODUCT_W-1:0] top;
    input signed [NIBBLE_PRODUCT_W-1:0] high;
    input signed [NIBBLE_PRODUCT_W-1:0] low;
    begin
      pair_top = $signed({
        {(PARTIAL_W - TOP_PRODUCT_W - NIBBLE_W - 2) {top[TOP_PRODUCT_W-1]}}, top, {(NIBBLE_W + 2) {1'b0}}
      }) + pair(high, low);
    end
  endfunction

  function signed [CS_W-1:0] saturate_out;
    input signed [ERR_W-NOTCH_STATE_FRAC-1:0] value;
    begin
      if (value > OUT_HIGH) begin
        saturate_out = OUT_HIGH[CS_W-1:0];
      end else if (value < OUT_LOW) begin
        saturate_out = OUT_LOW[CS_W-1:0];
      end else begin
        saturate_out = value[CS_W-1:0];
      end
    end
  endfunction

  // Frequency: freq_q holds F for the sample after the current one. Both
  // stepped values are worked out ahead in two half-word adds, so that the
  // update in phase 0 only picks one.
  reg  [NOTCH_FREQ_W-1:0] freq_q;
  reg  [             1:0] move_q;
  wire                    step_drop;
  reg  [             1:0] drop_q;
  wire [NOTCH_FREQ_W-1:0] step_up;
  wire [NOTCH_FREQ_W-1:0] step_down;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < NOTCH_FREQ_W; bit_index = bit_index + 1) begin : g_step_word
      assign step_up[bit_index]   = sec_step == bit_index;
      assign step_down[bit_index] = sec_step <= bit_index;
    end
  endgenerate

  // Stepped values. Both stages run free on every cycle. freq_q and the step
  // hold from the end of phase 0 to the end of phase 7, so the low halves
  // have settled by the end of phase 6 and the full words by the end of
  // phase 7. A load at the end of phase 7 is never followed by a step.
  localparam integer HALF_W = NOTCH_FREQ_W / 2;

  reg [HALF_W:0] up_low_q;
  reg [HALF_W:0] down_low_q;
  reg [HALF_W-1:0] up_high_q;
  reg [HALF_W-1:0] down_high_q;
  reg [HALF_W-1:0] freq_high_q;
  reg [NOTCH_FREQ_W-1:0] freq_up_q;
  reg [NOTCH_FREQ_W-1:0] freq_down_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_low_q    <= {(HALF_W + 1) {1'b0}};
      down_low_q  <= {(HALF_W + 1) {1'b0}};
      up_high_q   <= {HALF_W{1'b0}};
      down_high_q <= {HALF_W{1'b0}};
      freq_high_q <= {HALF_W{1'b0}};
      freq_up_q   <= {NOTCH_FREQ_W{1'b0}};
      freq_down_q <= {NOTCH_FREQ_W{1'b0}};
    end else begin
      up_low_q <= {1'b0, freq_q[HALF_W-1:0]} + {1'b0, step_up[HALF_W-1:0]};
      down_low_q <= {1'b0, freq_q[HALF_W-1:0]} + {1'b0, step_down[HALF_W-1:0]};
      up_high_q <= step_up[NOTCH_FREQ_W-1:HALF_W];
      down_high_q <= step_down[NOTCH_FREQ_W-1:HALF_W];
      freq_high_q <= freq_q[NOTCH_FREQ_W-1:HALF_W];
      freq_up_q <= {
        freq_high_q + up_high_q + {{(HALF_W - 1) {1'b0}}, up_low_q[HALF_W]}, up_low_q[HALF_W-1:0]
      };
      freq_down_q <= {
        freq_high_q + down_high_q + {{(HALF_W - 1) {1'b0}}, down_low_q[HALF_W]},
        down_low_q[HALF_W-1:0]
      };
    end
  end

  // A load also drops the two steps still on their way, whose gradients
  // were taken against the old frequency. The drop and the sign are folded
  // into the move one phase ahead.
  assign step_drop = (notch_step[PH_LOAD] && sec_freq_load) || drop_q != 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= {NOTCH_FREQ_W{1'b0}};
      drop_q <= 2'd0;
    end else if (notch_step[PH_LOAD] && sec_freq_load) begin
      freq_q <= sec_freq_value;
      drop_q <= 2'd2;
    end else if (notch_step[PH_STEP]) begin
      if (move_q[1]) begin
        freq_q <= freq_up_q;
      end else if (move_q[0]) begin
        freq_q <= freq_down_q;
      end
      if (drop_q != 2'd0) begin
        drop_q <= drop_q - 2'd1;
      end
    end
  end

  assign sec_freq = freq_q;

  // Rotation coefficients for the next sample, from the quarter-wave table
  // and a first-order step from the middle of the table interval
  reg signed [NOTCH_COEF_W-1:0] table_cos_q;
  reg signed [NOTCH_COEF_W-1:0] table_sin_q;
  reg signed [DELTA_PRODUCT_W-1:0] delta_product_q;
  reg signed [DELTA_W-1:0] delta_q;
  reg signed [NOTCH_COEF_W-1:0] rot_sin_row_q[0:DELTA_W-1];
  reg signed [NOTCH_COEF_W-1:0] rot_cos_row_q[0:DELTA_W-1];
  reg signed [ROT_PRODUCT_W-1:0] rot_sin_sum;
  reg signed [ROT_PRODUCT_W-1:0] rot_cos_sum;
  reg signed [NOTCH_COEF_W-1:0] rot_sin_round_q;
  reg signed [NOTCH_COEF_W-1:0] rot_cos_round_q;
  reg signed [NOTCH_COEF_W-1:0] coef_cos_q;
  reg signed [NOTCH_COEF_W-1:0] coef_sin_q;
  wire [NOTCH_TABLE_W-1:0] table_index;
  wire signed [NOTCH_RESIDUAL_W-1:0] residual;
  reg [14:0] quarter_near_q;
  reg [14:0] quarter_far_q;
  reg [1:0] quadrant_q;
  reg signed [NOTCH_COEF_W-1:0] table_cos;
  reg signed [NOTCH_COEF_W-1:0] table_sin;
  // Only the bits above the rounding shifts are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DELTA_PRODUCT_W-1:0] delta_rounded;
  wire signed [ROT_PRODUCT_W-1:0] rot_sin_rounded;
  wire signed [ROT_PRODUCT_W-1:0] rot_cos_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  integer row;
  integer delta_bit;

  assign table_index = freq_q[NOTCH_FREQ_W-1-:NOTCH_TABLE_W];
  assign residual = {
    ~freq_q[NOTCH_FREQ_W-NOTCH_TABLE_W-1], freq_q[NOTCH_FREQ_W-NOTCH_TABLE_W-2-:NOTCH_RESIDUAL_W-1]
  };
  assign delta_rounded = (delta_product_q + DELTA_HALF) >>> NOTCH_DELTA_SHIFT;
  assign rot_sin_rounded = rot_sin_sum >>> NOTCH_COEF_FRAC;
  assign rot_cos_rounded = rot_cos_sum >>> NOTCH_COEF_FRAC;

  // Sum of the rows with the rounding half, the row of the sign bit of delta
  // weighted -2^8
  always @(*) begin
    rot_sin_sum = ROT_HALF;
    rot_cos_sum = ROT_HALF;
    for (row = 0; row < DELTA_W - 1; row = row + 1) begin
      rot_sin_sum = rot_sin_sum + (widen_row(rot_sin_row_q[row]) <<< row);
      rot_cos_sum = rot_cos_sum + (widen_row(rot_cos_row_q[row]) <<< row);
    end
    rot_sin_sum = rot_sin_sum - (widen_row(rot_sin_row_q[DELTA_W-1]) <<< (DELTA_W - 1));
    rot_cos_sum = rot_cos_sum - (widen_row(rot_cos_row_q[DELTA_W-1]) <<< (DELTA_W - 1));
  end

  always @(*) begin
    case (quadrant_q)
      2'd0: begin
        table_cos = {1'b0, quarter_near_q};
        table_sin = {1'b0, quarter_far_q};
      end
      2'd1: begin
        table_cos = -{1'b0, quarter_far_q};
        table_sin = {1'b0, quarter_near_q};
      end
      2'd2: begin
        table_cos = -{1'b0, quarter_near_q};
        table_sin = -{1'b0, quarter_far_q};
      end
      default: begin
        table_cos = {1'b0, quarter_far_q};
        table_sin = -{1'b0, quarter_near_q};
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarter_near_q  <= 15'd0;
      quarter_far_q   <= 15'd0;
      quadrant_q      <= 2'd0;
      table_cos_q     <= {NOTCH_COEF_W{1'b0}};
      table_sin_q     <= {NOTCH_COEF_W{1'b0}};
      delta_product_q <= {DELTA_PRODUCT_W{1'b0}};
      delta_q         <= {DELTA_W{1'b0}};
      for (delta_bit = 0; delta_bit < DELTA_W; delta_bit = delta_bit + 1) begin
        rot_sin_row_q[delta_bit] <= {NOTCH_COEF_W{1'b0}};
        rot_cos_row_q[delta_bit] <= {NOTCH_COEF_W{1'b0}};
      end
      rot_sin_round_q <= {NOTCH_COEF_W{1'b0}};
      rot_cos_round_q <= {NOTCH_COEF_W{1'b0}};
      coef_cos_q      <= {NOTCH_COEF_W{1'b0}};
      coef_sin_q      <= {NOTCH_COEF_W{1'b0}};
    end else begin
      // Table look-up in phase 1, its quadrant in phase 2
      if (notch_step[PH_DELTA]) begin
        quarter_near_q  <= notch_quarter(table_index[5:0]);
        quarter_far_q   <= notch_quarter(~table_index[5:0]);
        quadrant_q      <= table_index[7:6];
        delta_product_q <= residual * TWO_PI;
      end
      if (notch_step[PH_DELTA_ROUND]) begin
        table_cos_q <= table_cos;
        table_sin_q <= table_sin;
        delta_q <= delta_rounded[DELTA_W-1:0];
      end

      // The step products are split into a row of the table value for
      // each bit of delta, and phase 4 adds the rows up with the rounding.
      // A multiply in one cycle missed the clock behind the fanout of delta.
      // The rows run free, without an enable. Their operands change only at
      // the end of phase 2, so the rows taken in phase 4 are those of phase 3.
      for (delta_bit = 0; delta_bit < DELTA_W; delta_bit = delta_bit + 1) begin
        rot_sin_row_q[delta_bit] <= delta_q[delta_bit] ? table_sin_q : {NOTCH_COEF_W{1'b0}};
        rot_cos_row_q[delta_bit] <= delta_q[delta_bit] ? table_cos_q : {NOTCH_COEF_W{1'b0}};
      end

      if (notch_step[PH_ROTATE_ROUND]) begin
        rot_sin_round_q <= rot_sin_rounded[NOTCH_COEF_W-1:0];
        rot_cos_round_q <= rot_cos_rounded[NOTCH_COEF_W-1:0];
      end
      if (notch_step[PH_COEF]) begin
        coef_cos_q <= table_cos_q - rot_sin_round_q;
        coef_sin_q <= table_sin_q + rot_cos_round_q;
      end
    end
  end

  // Filter
  reg signed  [   NOTCH_STATE_W-1:0] state_i_q;
  reg signed  [   NOTCH_STATE_W-1:0] state_q_q;
  reg signed  [   NOTCH_STATE_W-1:0] rotate_i_q;
  reg signed  [   NOTCH_STATE_W-1:0] rotate_q_q;
  reg signed  [NIBBLE_PRODUCT_W-1:0] part_cr_q     [0:NIBBLES-1];
  reg signed  [NIBBLE_PRODUCT_W-1:0] part_si_q     [0:NIBBLES-1];
  reg signed  [NIBBLE_PRODUCT_W-1:0] part_sr_q     [0:NIBBLES-1];
  reg signed  [NIBBLE_PRODUCT_W-1:0] part_ci_q     [0:NIBBLES-1];
  reg signed  [   TOP_PRODUCT_W-1:0] part_cr_top_q;
  reg signed  [   TOP_PRODUCT_W-1:0] part_si_top_q;
  reg signed  [   TOP_PRODUCT_W-1:0] part_sr_top_q;
  reg signed  [   TOP_PRODUCT_W-1:0] part_ci_top_q;
  reg signed  [     SLICE_SUM_W-1:0] slice_i_q     [        0:2];
  reg signed  [     SLICE_SUM_W-1:0] slice_q_q     [        0:2];
  // Bits below the rounding shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [           SUM_W-1:0] sum_i_q;
  reg signed  [           SUM_W-1:0] sum_q_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [             W_W-1:0] rot_i_q;
  reg signed  [             W_W-1:0] rot_q_q;
  reg signed  [             W_W-1:0] pole_i_q;
  reg signed  [             W_W-1:0] pole_q_q;
  reg signed  [          FEED_W-1:0] feed_i_q;
  reg signed  [          FEED_W-1:0] feed_q_q;
  reg signed  [            CS_W-1:0] result_i_q;
  reg signed  [            CS_W-1:0] result_q_q;
  reg signed  [     GRAD_HIGH_W-1:0] grad_a_high_q;
  reg signed  [     GRAD_HIGH_W-1:0] grad_b_high_q;
  reg signed  [      GRAD_LOW_W-1:0] grad_a_low_q;
  reg signed  [      GRAD_LOW_W-1:0] grad_b_low_q;
  reg signed  [          GRAD_W-1:0] grad_a_q;
  reg signed  [          GRAD_W-1:0] grad_b_q;
  reg         [            CS_W-1:0] out_i_q;
  reg         [            CS_W-1:0] out_q_q;
  reg                                out_flag_q;
  reg signed  [            CS_W-1:0] input_i_q;
  reg signed  [            CS_W-1:0] input_q_q;
  reg                                input_flag_q;
  wire signed [          NIBBLE_W:0] state_i_nibble[0:NIBBLES-1];
  wire signed [          NIBBLE_W:0] state_q_nibble[0:NIBBLES-1];
  wire signed [                 1:0] state_i_top;
  wire signed [                 1:0] state_q_top;
  wire signed [            FEED_W:0] drive_i;
  wire signed [            FEED_W:0] drive_q;
  // Only the bits above the rounding shift are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [           ERR_W-1:0] out_round_i;
  wire signed [           ERR_W-1:0] out_round_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [      GRAD_TAP_W-1:0] tap_i;
  wire signed [      GRAD_TAP_W-1:0] tap_q;
  wire signed [             W_W-1:0] rot_next_i;
  wire signed [             W_W-1:0] rot_next_q;
  wire signed [             W_W-1:0] pole_i;
  wire signed [             W_W-1:0] pole_q;

  // The state in six 4-bit nibbles, so that each rotation product is 16 x 5
  // bits. Pairs of nibbles make the three slices. The upper two bits of the
  // top nibble, which hold the sign, get 16 x 2 products of their own,
  // because the products of the signed nibble were the latest paths of the
  // notch, behind the fanout of the sign bit.
  genvar nibble;
  generate
    for (nibble = 0; nibble < NIBBLES - 1; nibble = nibble + 1) begin : g_nibble
      assign state_i_nibble[nibble] = {1'b0, rotate_i_q[nibble*NIBBLE_W+:NIBBLE_W]};
      assign state_q_nibble[nibble] = {1'b0, rotate_q_q[nibble*NIBBLE_W+:NIBBLE_W]};
    end
  endgenerate
  assign state_i_nibble[NIBBLES-1] = {3'b000, rotate_i_q[NOTCH_STATE_W-3-:2]};
  assign state_q_nibble[NIBBLES-1] = {3'b000, rotate_q_q[NOTCH_STATE_W-3-:2]};
  assign state_i_top = rotate_i_q[NOTCH_STATE_W-1-:2];
  assign state_q_top = rotate_q_q[NOTCH_STATE_W-1-:2];
  assign drive_i = {{(FEED_W + 1 - CS_W - NOTCH_STATE_FRAC) {input_i_q[CS_W-1]}}, input_i_q, {NOTCH_STATE_FRAC{1'b0}}}
      + {feed_i_q[FEED_W-1], feed_i_q};
  assign drive_q = {{(FEED_W + 1 - CS_W - NOTCH_STATE_FRAC) {input_q_q[CS_W-1]}}, input_q_q, {NOTCH_STATE_FRAC{1'b0}}}
      + {feed_q_q[FEED_W-1], feed_q_q};
  assign out_round_i = {{(ERR_W - NOTCH_STATE_W) {state_i_q[NOTCH_STATE_W-1]}}, state_i_q}
      - {{(ERR_W - W_W) {rot_i_q[W_W-1]}}, rot_i_q} + OUT_HALF;
  assign out_round_q = {{(ERR_W - NOTCH_STATE_W) {state_q_q[NOTCH_STATE_W-1]}}, state_q_q}
      - {{(ERR_W - W_W) {rot_q_q[W_W-1]}}, rot_q_q} + OUT_HALF;
  assign tap_i = rot_i_q[W_W-1:NOTCH_GRAD_SHIFT];
  assign tap_q = rot_q_q[W_W-1:NOTCH_GRAD_SHIFT];
  assign rot_next_i = sum_i_q[SUM_W-1:NOTCH_COEF_FRAC];
  assign rot_next_q = sum_q_q[SUM_W-1:NOTCH_COEF_FRAC];
  assign pole_i = rot_next_i >>> sec_radius;
  assign pole_q = rot_next_q >>> sec_radius;

  integer slice;
  integer part;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_i_q  <= {NOTCH_STATE_W{1'b0}};
      state_q_q  <= {NOTCH_STATE_W{1'b0}};
      rotate_i_q <= {NOTCH_STATE_W{1'b0}};
      rotate_q_q <= {NOTCH_STATE_W{1'b0}};
      for (part = 0; part < NIBBLES; part = part + 1) begin
        part_cr_q[part] <= {NIBBLE_PRODUCT_W{1'b0}};
        part_si_q[part] <= {NIBBLE_PRODUCT_W{1'b0}};
        part_sr_q[part] <= {NIBBLE_PRODUCT_W{1'b0}};
        part_ci_q[part] <= {NIBBLE_PRODUCT_W{1'b0}};
      end
      part_cr_top_q <= {TOP_PRODUCT_W{1'b0}};
      part_si_top_q <= {TOP_PRODUCT_W{1'b0}};
      part_sr_top_q <= {TOP_PRODUCT_W{1'b0}};
      part_ci_top_q <= {TOP_PRODUCT_W{1'b0}};
      for (slice = 0; slice < 3; slice = slice + 1) begin
        slice_i_q[slice] <= {SLICE_SUM_W{1'b0}};
        slice_q_q[slice] <= {SLICE_SUM_W{1'b0}};
      end
      sum_i_q       <= {SUM_W{1'b0}};
      sum_q_q       <= {SUM_W{1'b0}};
      rot_i_q       <= {W_W{1'b0}};
      rot_q_q       <= {W_W{1'b0}};
      pole_i_q      <= {W_W{1'b0}};
      pole_q_q      <= {W_W{1'b0}};
      feed_i_q      <= {FEED_W{1'b0}};
      feed_q_q      <= {FEED_W{1'b0}};
      result_i_q    <= {CS_W{1'b0}};
      result_q_q    <= {CS_W{1'b0}};
      grad_a_high_q <= {GRAD_HIGH_W{1'b0}};
      grad_b_high_q <= {GRAD_HIGH_W{1'b0}};
      grad_a_low_q  <= {GRAD_LOW_W{1'b0}};
      grad_b_low_q  <= {GRAD_LOW_W{1'b0}};
      grad_a_q      <= {GRAD_W{1'b0}};
      grad_b_q      <= {GRAD_W{1'b0}};
      move_q        <= 2'd0;
      out_i_q       <= {CS_W{1'b0}};
      out_q_q       <= {CS_W{1'b0}};
      out_flag_q    <= 1'b1;
      input_i_q     <= {CS_W{1'b0}};
      input_q_q     <= {CS_W{1'b0}};
      input_flag_q  <= 1'b1;
    end else begin
      // The sample is taken in from the port in phase 0, so that the state
      // update of phase 3 starts from a register.
      if (notch_step[PH_INPUT]) begin
        input_i_q    <= sec_in_i;
        input_q_q    <= sec_in_q;
        input_flag_q <= sec_in_flag;
      end

      // The rotation runs free on every cycle, without enables: a copy of the
      // state, the nibble products, the slices, the full sum, then w with its
      // pole term, then the feedback. The coefficients change at the end of
      // phase 5 and the state at the end of phase 3, so w has settled by
      // phase 2 of the next period and the feedback by phase 3, and w holds
      // until the end of phase 0 after that. The copy keeps the fanout of
      // the state registers off the multipliers.
      rotate_i_q <= state_i_q;
      rotate_q_q <= state_q_q;
      for (part = 0; part < NIBBLES; part = part + 1) begin
        part_cr_q[part] <= coef_cos_q * state_i_nibble[part];
        part_si_q[part] <= coef_sin_q * state_q_nibble[part];
        part_sr_q[part] <= coef_sin_q * state_i_nibble[part];
        part_ci_q[part] <= coef_cos_q * state_q_nibble[part];
      end
      part_cr_top_q <= coef_cos_q * state_i_top;
      part_si_top_q <= coef_sin_q * state_q_top;
      part_sr_top_q <= coef_sin_q * state_i_top;
      part_ci_top_q <= coef_cos_q * state_q_top;
      for (slice = 0; slice < 2; slice = slice + 1) begin
        slice_i_q[slice] <= pair(
            part_cr_q[2*slice+1], part_cr_q[2*slice]
        ) - pair(
            part_si_q[2*slice+1], part_si_q[2*slice]
        );
        slice_q_q[slice] <= pair(
            part_sr_q[2*slice+1], part_sr_q[2*slice]
        ) + pair(
            part_ci_q[2*slice+1], part_ci_q[2*slice]
        );
      end
      slice_i_q[2] <= pair_top(
          part_cr_top_q, part_cr_q[NIBBLES-1], part_cr_q[NIBBLES-2]
      ) - pair_top(
          part_si_top_q, part_si_q[NIBBLES-1], part_si_q[NIBBLES-2]
      );
      slice_q_q[2] <= pair_top(
          part_sr_top_q, part_sr_q[NIBBLES-1], part_sr_q[NIBBLES-2]
      ) + pair_top(
          part_ci_top_q, part_ci_q[NIBBLES-1], part_ci_q[NIBBLES-2]
      );
      sum_i_q <= join_slices(slice_i_q[2][SLICE_SUM_W-2:0], slice_i_q[1], slice_i_q[0]) + SUM_HALF;
      sum_q_q <= join_slices(slice_q_q[2][SLICE_SUM_W-2:0], slice_q_q[1], slice_q_q[0]) + SUM_HALF;

      rot_i_q <= rot_next_i;
      rot_q_q <= rot_next_q;
      pole_i_q <= pole_i;
      pole_q_q <= pole_q;
      feed_i_q <= {rot_i_q[W_W-1], rot_i_q} - {pole_i_q[W_W-1], pole_i_q};
      feed_q_q <= {rot_q_q[W_W-1], rot_q_q} - {pole_q_q[W_W-1], pole_q_q};

      // A blanked sample keeps the state turning at the estimate, and a
      // disabled section keeps it at zero.
      if (notch_step[PH_STATE]) begin
        if (!sec_enable) begin
          state_i_q <= {NOTCH_STATE_W{1'b0}};
          state_q_q <= {NOTCH_STATE_W{1'b0}};
        end else if (input_flag_q) begin
          state_i_q <= saturate_state({{2{rot_i_q[W_W-1]}}, rot_i_q});
          state_q_q <= saturate_state({{2{rot_q_q[W_W-1]}}, rot_q_q});
        end else begin
          state_i_q <= saturate_state(drive_i);
          state_q_q <= saturate_state(drive_q);
        end
      end
      if (notch_step[PH_ROUND]) begin
        result_i_q <= saturate_out(out_round_i[ERR_W-1:NOTCH_STATE_FRAC]);
        result_q_q <= saturate_out(out_round_q[ERR_W-1:NOTCH_STATE_FRAC]);
      end
      // Gradient products from the two halves of each output rail
      if (notch_step[PH_GRADIENT]) begin
        grad_a_high_q <= $signed(result_i_q[CS_W-1:RESULT_LOW_W]) * tap_q;
        grad_b_high_q <= $signed(result_q_q[CS_W-1:RESULT_LOW_W]) * tap_i;
        grad_a_low_q  <= $signed({1'b0, result_i_q[RESULT_LOW_W-1:0]}) * tap_q;
        grad_b_low_q  <= $signed({1'b0, result_q_q[RESULT_LOW_W-1:0]}) * tap_i;
      end
      if (notch_step[PH_GRADIENT_SUM]) begin
        grad_a_q <= $signed(
            {grad_a_high_q, {RESULT_LOW_W{1'b0}}}
        ) + $signed(
            {{(GRAD_W - GRAD_LOW_W) {grad_a_low_q[GRAD_LOW_W-1]}}, grad_a_low_q}
        );
        grad_b_q <= $signed(
            {grad_b_high_q, {RESULT_LOW_W{1'b0}}}
        ) + $signed(
            {{(GRAD_W - GRAD_LOW_W) {grad_b_low_q[GRAD_LOW_W-1]}}, grad_b_low_q}
        );
      end
      // Move up, down or not at all, taken by the frequency in phase 0
      if (notch_step[PH_SIGN]) begin
        if (!sec_enable || input_flag_q || grad_a_q == grad_b_q || step_drop) begin
          move_q <= 2'd0;
        end else begin
          move_q <= (grad_a_q < grad_b_q) ? 2'b10 : 2'b01;
        end
        if (!sec_enable) begin
          out_i_q    <= input_i_q;
          out_q_q    <= input_q_q;
          out_flag_q <= input_flag_q;
        end else if (input_flag_q) begin
          out_i_q    <= {CS_W{1'b0}};
          out_q_q    <= {CS_W{1'b0}};
          out_flag_q <= 1'b1;
        end else begin
          out_i_q    <= result_i_q;
          out_q_q    <= result_q_q;
          out_flag_q <= 1'b0;
        end
      end
    end
  end

  assign sec_out_i    = out_i_q;
  assign sec_out_q    = out_q_q;
  assign sec_out_flag = out_flag_q;

endmodule
