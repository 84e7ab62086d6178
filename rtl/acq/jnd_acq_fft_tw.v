// Twiddle multiplier between two radix-2^2 pairs, eight cycles long. From the
// point's position in the frame we form its twiddle exponent, fold the angle
// into the first eighth of the circle, read cosine and sine from the ROM and
// unfold them. Each output rail is then one carry-save sum of digit rows,
// rounded by a carry-propagate add in three parts. Points whose exponent is
// zero, and all points while the pair is not used at this frame size, pass
// exactly.
module jnd_acq_fft_tw #(
    parameter integer LOG2N_MAX = 15,
    parameter integer DATA_W = 16,
    parameter integer FORWARD = 1,
    parameter integer PAIR = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       3:0] tw_log2n,
    input  wire              tw_in_valid,
    input  wire              tw_in_start,
    input  wire [DATA_W-1:0] tw_in_re,
    input  wire [DATA_W-1:0] tw_in_im,
    output wire              tw_out_valid,
    output wire              tw_out_start,
    output reg  [DATA_W-1:0] tw_out_re,
    output reg  [DATA_W-1:0] tw_out_im
);

  localparam integer POS_W = LOG2N_MAX;
  localparam integer LATENCY = 8;

  // Angles count in 2^15 steps per turn, as the ROM does
  localparam integer ANGLE_W = 15;
  localparam integer ROM_ADDR_W = 13;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = DATA_W + COEF_W;
  localparam integer MULT_W = DATA_W + 2;
  localparam integer ROUND_W = PROD_W - (COEF_W - 1);
  localparam integer DIGITS = COEF_W / 2;
  localparam integer ROWS = 2 * DIGITS + 1;
  localparam integer SAVED = 6;
  localparam integer TREE = 3 * ROWS - 3 * SAVED + SAVED;
  localparam integer LAST_TREE = 3 * SAVED - 4;

  // Three times the data is made in two halves over stages 2 and 3
  localparam integer THRICE_LOW = MULT_W / 2;

  // Parts of the carry-propagate add: bits below the rounding point, then two
  // parts of the result
  localparam integer ROUND_LSB = COEF_W - 1;
  localparam integer MIDDLE_W = ROUND_W / 2;
  localparam integer HIGH_LSB = ROUND_LSB + MIDDLE_W;
  localparam integer HIGH_W = PROD_W - HIGH_LSB;

  // Forward pair k: bit TOP of the position scaled to LOG2N_MAX bits is k1
  localparam integer TOP = LOG2N_MAX - 1 - 2 * PAIR;
  localparam integer FWD_SHIFT = 2 * PAIR + ANGLE_W - LOG2N_MAX;

  // Inverse pair t: blocks of 4^t points, angles in 4^(t+1) steps per turn
  localparam integer BLOCK_LOG2 = 2 * PAIR;
  localparam integer INV_SHIFT = ANGLE_W - BLOCK_LOG2 - 2;
  localparam integer INV_W = BLOCK_LOG2 + 2;

  // Low angle bits that are always zero; the ROM address drops them so that
  // the table shrinks to the angles this pair can use
  localparam integer ZERO_BITS = (FORWARD != 0) ? FWD_SHIFT : (INV_SHIFT > 0) ? INV_SHIFT : 0;
  localparam integer ADDR_ZERO = (ZERO_BITS > ROM_ADDR_W - 1) ? ROM_ADDR_W - 1 : ZERO_BITS;
  localparam integer INV_LOW = (INV_SHIFT < 0) ? -INV_SHIFT : 0;
  localparam integer INV_HIGH = (INV_W - 1 + INV_SHIFT > ANGLE_W - 1) ? ANGLE_W - 1 - INV_SHIFT : INV_W - 1;

  localparam [POS_W-1:0] POS_ZERO = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_ONE = {{(POS_W - 1) {1'b0}}, 1'b1};
  localparam integer FWD_MIN = 2 * PAIR + 3;
  localparam integer INV_MIN = 2 * PAIR + 1;
  localparam [3:0] FWD_MIN_LOG2N = FWD_MIN[3:0];
  localparam [3:0] INV_MIN_LOG2N = INV_MIN[3:0];
  localparam [3:0] SIZE_MAX = LOG2N_MAX[3:0];

  // Position in the frame
  reg  [POS_W-1:0] tw_pos_q;
  wire [POS_W-1:0] tw_pos = tw_in_start ? POS_ZERO : tw_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_pos_q <= POS_ZERO;
    end else if (tw_in_valid) begin
      tw_pos_q <= tw_pos + POS_ONE;
    end
  end

  // Frame size, registered here; its first point reaches a twiddle
  // multiplier many cycles after a change
  reg [3:0] tw_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_size <= SIZE_MAX;
    end else begin
      tw_size <= tw_log2n;
    end
  end

  // Exponent
  reg [ANGLE_W-1:0] tw_angle;
  reg tw_used;
  integer bit_index;

  generate
    if (FORWARD != 0) begin : g_forward
      // n3 * (k1 + 2 k2) for positions k1 M/2 + k2 M/4 + n3, M = N / 4^k
      wire [POS_W-1:0] tw_aligned = tw_pos << (SIZE_MAX - tw_size);
      wire tw_k1 = tw_aligned[TOP];
      wire tw_k2 = tw_aligned[TOP-1];
      wire [TOP-2:0] tw_n3 = tw_aligned[TOP-2:0];
      wire [TOP:0] tw_exponent = ({2'b00, tw_n3} & {(TOP + 1) {tw_k1}}) +
          ({1'b0, tw_n3, 1'b0} & {(TOP + 1) {tw_k2}});

      always @(*) begin
        tw_used  = (tw_size >= FWD_MIN_LOG2N);
        tw_angle = {ANGLE_W{1'b0}};
        for (bit_index = 0; bit_index <= TOP; bit_index = bit_index + 1) begin
          tw_angle[bit_index+FWD_SHIFT] = tw_exponent[bit_index];
        end
      end
    end else begin : g_inverse
      // r * k for positions b P + k, P = 4^t, with r = 0, 2, 1, 3 for b = 0 to 3
      wire [POS_W:0] tw_pos_ext = {1'b0, tw_pos};
      wire tw_b0 = tw_pos_ext[BLOCK_LOG2];
      wire tw_b1 = tw_pos_ext[BLOCK_LOG2+1];
      wire [BLOCK_LOG2-1:0] tw_k = tw_pos_ext[BLOCK_LOG2-1:0];
      wire [INV_W-1:0] tw_exponent = ({2'b00, tw_k} & {INV_W{tw_b1}}) +
          ({1'b0, tw_k, 1'b0} & {INV_W{tw_b0}});

      // The last pair of an odd LOG2N_MAX sees even exponents only, and drops bit 0
      always @(*) begin
        tw_used  = (tw_size >= INV_MIN_LOG2N);
        tw_angle = {ANGLE_W{1'b0}};
        for (bit_index = INV_LOW; bit_index <= INV_HIGH; bit_index = bit_index + 1) begin
          tw_angle[bit_index+INV_SHIFT] = tw_exponent[bit_index];
        end
      end
    end
  endgenerate

  // Stage 1: exponent
  reg [LATENCY-1:0] tw_valid_q;
  reg [LATENCY-1:0] tw_start_q;
  reg [ANGLE_W-1:0] tw_angle_s1;
  reg tw_unity_s1;
  reg [DATA_W-1:0] tw_re_s1;
  reg [DATA_W-1:0] tw_im_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_valid_q <= {LATENCY{1'b0}};
      tw_start_q <= {LATENCY{1'b0}};
    end else begin
      tw_valid_q <= {tw_valid_q[LATENCY-2:0], tw_in_valid};
      tw_start_q <= {tw_start_q[LATENCY-2:0], tw_in_valid && tw_in_start};
    end
  end

  assign tw_out_valid = tw_valid_q[LATENCY-1];
  assign tw_out_start = tw_start_q[LATENCY-1];

  always @(posedge clk) begin
    tw_angle_s1 <= tw_angle;
    tw_unity_s1 <= !tw_used || (tw_angle == {ANGLE_W{1'b0}});
    tw_re_s1    <= tw_in_re;
    tw_im_s1    <= tw_in_im;
  end

  // Stage 2: octant and ROM address
  reg [2:0] tw_octant_s2;
  reg [ROM_ADDR_W-1:ADDR_ZERO] tw_addr_s2;
  reg tw_unity_s2;
  reg [DATA_W-1:0] tw_re_s2;
  reg [DATA_W-1:0] tw_im_s2;
  wire [ROM_ADDR_W-1:0] tw_residue = {1'b0, tw_angle_s1[ROM_ADDR_W-2:0]};
  wire [ROM_ADDR_W-1:0] tw_eighth = {1'b1, {(ROM_ADDR_W - 1) {1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROM_ADDR_W-1:0] tw_addr = tw_angle_s1[ANGLE_W-3] ? tw_eighth - tw_residue : tw_residue;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    tw_octant_s2 <= tw_angle_s1[ANGLE_W-1:ANGLE_W-3];
    tw_addr_s2 <= tw_addr[ROM_ADDR_W-1:ADDR_ZERO];
    tw_unity_s2 <= tw_unity_s1;
    tw_re_s2 <= tw_re_s1;
    tw_im_s2 <= tw_im_s1;
  end

  // Three times the data, low half
  reg [THRICE_LOW:0] tw_re3_low_s2;
  reg [THRICE_LOW:0] tw_im3_low_s2;

  always @(posedge clk) begin
    tw_re3_low_s2 <= {1'b0, tw_re_s1[THRICE_LOW-1:0]} + {1'b0, tw_re_s1[THRICE_LOW-2:0], 1'b0};
    tw_im3_low_s2 <= {1'b0, tw_im_s1[THRICE_LOW-1:0]} + {1'b0, tw_im_s1[THRICE_LOW-2:0], 1'b0};
  end

  // Stage 3: ROM read
  wire [COEF_W-2:0] tw_rom_cos;
  wire [COEF_W-2:0] tw_rom_sin;
  reg [2:0] tw_octant_s3;
  reg tw_unity_s3;
  reg [DATA_W-1:0] tw_re_s3;
  reg [DATA_W-1:0] tw_im_s3;

  wire [ROM_ADDR_W-1:0] tw_rom_addr;

  generate
    if (ADDR_ZERO > 0) begin : g_addr_zero
      assign tw_rom_addr = {tw_addr_s2, {ADDR_ZERO{1'b0}}};
    end else begin : g_addr_full
      assign tw_rom_addr = tw_addr_s2;
    end
  endgenerate

  jnd_acq_twiddle u_rom (
      .clk        (clk),
      .tw_rom_addr(tw_rom_addr),
      .tw_rom_cos (tw_rom_cos),
      .tw_rom_sin (tw_rom_sin)
  );

  always @(posedge clk) begin
    tw_octant_s3 <= tw_octant_s2;
    tw_unity_s3 <= tw_unity_s2;
    tw_re_s3 <= tw_re_s2;
    tw_im_s3 <= tw_im_s2;
  end

  // Three times the data, high half
  localparam integer THRICE_HIGH = MULT_W - THRICE_LOW;
  wire [THRICE_HIGH:0] tw_re_upper_s2 = {{2{tw_re_s2[DATA_W-1]}}, tw_re_s2[DATA_W-1:THRICE_LOW-1]};
  wire [THRICE_HIGH:0] tw_im_upper_s2 = {{2{tw_im_s2[DATA_W-1]}}, tw_im_s2[DATA_W-1:THRICE_LOW-1]};
  reg [MULT_W-1:0] tw_re3_s3;
  reg [MULT_W-1:0] tw_im3_s3;

  always @(posedge clk) begin
    tw_re3_s3 <= {
      tw_re_upper_s2[THRICE_HIGH:1] + tw_re_upper_s2[THRICE_HIGH-1:0] +
                  {{(THRICE_HIGH - 1) {1'b0}}, tw_re3_low_s2[THRICE_LOW]},
      tw_re3_low_s2[THRICE_LOW-1:0]
    };
    tw_im3_s3 <= {
      tw_im_upper_s2[THRICE_HIGH:1] + tw_im_upper_s2[THRICE_HIGH-1:0] +
                  {{(THRICE_HIGH - 1) {1'b0}}, tw_im3_low_s2[THRICE_LOW]},
      tw_im3_low_s2[THRICE_LOW-1:0]
    };
  end

  // Stage 4: unfold the octant into cos and sin of the whole angle. Octants
  // 1, 2, 5 and 6 swap the two, 2 to 5 negate the cosine and 4 to 7 the sine.
  // The forward transform multiplies by cos - j sin, the inverse by cos + j sin.
  // The real part takes the sine negated, so that both rails are plain sums.
  // Each product gets its own copy of data and coefficient, because one
  // register would drive some 200 mux inputs.
  wire tw_swap = tw_octant_s3[0] ^ tw_octant_s3[1];
  wire tw_cos_negate = tw_octant_s3[1] ^ tw_octant_s3[2];
  wire tw_sin_negate = tw_octant_s3[2] ^ (FORWARD != 0);
  wire signed [COEF_W-1:0] tw_cos_mag = {1'b0, tw_swap ? tw_rom_sin : tw_rom_cos};
  wire signed [COEF_W-1:0] tw_sin_mag = {1'b0, tw_swap ? tw_rom_cos : tw_rom_sin};
  wire signed [COEF_W-1:0] tw_cos = tw_cos_negate ? -tw_cos_mag : tw_cos_mag;
  wire signed [COEF_W-1:0] tw_sin = tw_sin_negate ? -tw_sin_mag : tw_sin_mag;
  wire signed [COEF_W-1:0] tw_sin_neg = tw_sin_negate ? tw_sin_mag : -tw_sin_mag;
  wire [MULT_W-1:0] tw_re_wide_s3 = {{2{tw_re_s3[DATA_W-1]}}, tw_re_s3};
  wire [MULT_W-1:0] tw_im_wide_s3 = {{2{tw_im_s3[DATA_W-1]}}, tw_im_s3};

  // Products 0 to 3: re * cos and im * -sin (real), re * sin and im * cos
  // (imaginary)
  reg [MULT_W-1:0] tw_once_s4[0:3];
  reg [MULT_W-1:0] tw_thrice_s4[0:3];
  reg [COEF_W-1:0] tw_coef_s4[0:3];
  reg tw_unity_s4;
  reg [DATA_W-1:0] tw_re_s4;
  reg [DATA_W-1:0] tw_im_s4;

  always @(posedge clk) begin
    tw_once_s4[0]   <= tw_re_wide_s3;
    tw_once_s4[1]   <= tw_im_wide_s3;
    tw_once_s4[2]   <= tw_re_wide_s3;
    tw_once_s4[3]   <= tw_im_wide_s3;
    tw_thrice_s4[0] <= tw_re3_s3;
    tw_thrice_s4[1] <= tw_im3_s3;
    tw_thrice_s4[2] <= tw_re3_s3;
    tw_thrice_s4[3] <= tw_im3_s3;
    tw_coef_s4[0]   <= tw_cos;
    tw_coef_s4[1]   <= tw_sin_neg;
    tw_coef_s4[2]   <= tw_sin;
    tw_coef_s4[3]   <= tw_cos;
    tw_unity_s4     <= tw_unity_s3;
    tw_re_s4        <= tw_re_s3;
    tw_im_s4        <= tw_im_s3;
  end

  // Data times an unsigned digit
  function [MULT_W-1:0] multiple;
    input [MULT_W-1:0] once;
    input [MULT_W-1:0] thrice;
    input [1:0] digit;
    begin
      case (digit)
        2'd0: multiple = {MULT_W{1'b0}};
        2'd1: multiple = once;
        2'd2: multiple = {once[MULT_W-2:0], 1'b0};
        default: multiple = thrice;
      endcase
    end
  endfunction

  // Row of a digit at its place, modulo 2^PROD_W. The top digit is signed
  // (-2 to 1), and its negative values are taken as the complement of the
  // multiple, with 2^(2 DIGITS - 2) added in the correction row.
  function [PROD_W-1:0] row;
    input [MULT_W-1:0] once;
    input [MULT_W-1:0] thrice;
    input [1:0] digit;
    input integer digit_place;
    reg [MULT_W-1:0] value;
    reg [PROD_W-1:0] wide;
    begin
      if (digit_place == DIGITS - 1) begin
        value = multiple(once, thrice, {digit[1] && !digit[0], digit[0]}) ^ {MULT_W{digit[1]}};
      end else begin
        value = multiple(once, thrice, digit);
      end
      wide = {{(PROD_W - MULT_W) {value[MULT_W-1]}}, value};
      row  = wide << (2 * digit_place);
    end
  endfunction

  // Stages 5 and 6: the rows of each output rail and their carry-save sum.
  // Three rows at a time become two, taken in order from a queue that the
  // results join. Stage 5 stops at six rows, and stage 6 takes them to two
  // and adds the bits below the rounding point, which only give a carry.
  reg [PROD_W-1:0] tw_tree[0:1][0:TREE-1];
  reg [1:0] tw_negatives[0:1];
  integer rail;
  integer term;
  integer place;
  integer step;

  always @(*) begin
    for (rail = 0; rail < 2; rail = rail + 1) begin
      tw_negatives[rail] = 2'd0;
      for (term = 0; term < 2; term = term + 1) begin
        for (place = 0; place < DIGITS; place = place + 1) begin
          tw_tree[rail][DIGITS*term+place] = row(
            tw_once_s4[2*rail+term],
            tw_thrice_s4[2*rail+term],
            tw_coef_s4[2*rail+term][2*place+:2],
            place
          );
        end
        tw_negatives[rail] = tw_negatives[rail] + {1'b0, tw_coef_s4[2*rail+term][COEF_W-1]};
      end
      tw_tree[rail][ROWS-1] = ({{(PROD_W - 2) {1'b0}}, tw_negatives[rail]} + {{(PROD_W - 1) {1'b0}}, 1'b1}) <<
          (COEF_W - 2);
      for (step = 0; step < ROWS - SAVED; step = step + 1) begin
        tw_tree[rail][ROWS+2*step] = tw_tree[rail][3*step] ^ tw_tree[rail][3*step+1] ^ tw_tree[rail][3*step+2];
        tw_tree[rail][ROWS+2*step+1] = ((tw_tree[rail][3*step] & tw_tree[rail][3*step+1]) |
            (tw_tree[rail][3*step] & tw_tree[rail][3*step+2]) |
            (tw_tree[rail][3*step+1] & tw_tree[rail][3*step+2])) << 1;
      end
    end
  end

  reg [PROD_W-1:0] tw_rows_s5[0:1][0:SAVED-1];
  integer output_rail;
  integer output_row;

  always @(posedge clk) begin
    for (output_rail = 0; output_rail < 2; output_rail = output_rail + 1) begin
      for (output_row = 0; output_row < SAVED; output_row = output_row + 1) begin
        tw_rows_s5[output_rail][output_row] <= tw_tree[output_rail][3*(ROWS-SAVED)+output_row];
      end
    end
  end

  // Stages 6 to 8: the last two carry-save steps and the low part, then the
  // middle part, then the high part with the saturation
  reg [PROD_W-1:0] tw_last_tree[0:1][0:LAST_TREE-1];
  reg [PROD_W-1:0] tw_sum[0:1];
  reg [PROD_W-1:0] tw_carry[0:1];
  integer last_step;
  reg [ROUND_LSB:0] tw_low_sum[0:1];
  reg [MIDDLE_W:0] tw_middle_sum[0:1];
  reg [HIGH_W-1:0] tw_high_sum[0:1];
  reg tw_low_carry_s6[0:1];
  reg [PROD_W-1:ROUND_LSB] tw_sum_s6[0:1];
  reg [PROD_W-1:ROUND_LSB] tw_carry_s6[0:1];
  reg tw_middle_carry_s7[0:1];
  reg [MIDDLE_W-1:0] tw_middle_s7[0:1];
  reg [PROD_W-1:HIGH_LSB] tw_sum_s7[0:1];
  reg [PROD_W-1:HIGH_LSB] tw_carry_s7[0:1];
  integer add_rail;

  always @(*) begin
    for (add_rail = 0; add_rail < 2; add_rail = add_rail + 1) begin
      for (last_step = 0; last_step < SAVED; last_step = last_step + 1) begin
        tw_last_tree[add_rail][last_step] = tw_rows_s5[add_rail][last_step];
      end
      for (last_step = 0; last_step < SAVED - 2; last_step = last_step + 1) begin
        tw_last_tree[add_rail][SAVED+2*last_step] = tw_last_tree[add_rail][3*last_step] ^
            tw_last_tree[add_rail][3*last_step+1] ^ tw_last_tree[add_rail][3*last_step+2];
        tw_last_tree[add_rail][SAVED+2*last_step+1] = ((tw_last_tree[add_rail][3*last_step] &
            tw_last_tree[add_rail][3*last_step+1]) | (tw_last_tree[add_rail][3*last_step] &
            tw_last_tree[add_rail][3*last_step+2]) | (tw_last_tree[add_rail][3*last_step+1] &
            tw_last_tree[add_rail][3*last_step+2])) << 1;
      end
      tw_sum[add_rail] = tw_last_tree[add_rail][LAST_TREE-2];
      tw_carry[add_rail] = tw_last_tree[add_rail][LAST_TREE-1];
      tw_low_sum[add_rail] = {1'b0, tw_sum[add_rail][ROUND_LSB-1:0]} + {1'b0, tw_carry[add_rail][ROUND_LSB-1:0]};
      tw_middle_sum[add_rail] = {1'b0, tw_sum_s6[add_rail][HIGH_LSB-1:ROUND_LSB]} +
          {1'b0, tw_carry_s6[add_rail][HIGH_LSB-1:ROUND_LSB]} + {{MIDDLE_W{1'b0}}, tw_low_carry_s6[add_rail]};
      tw_high_sum[add_rail] = tw_sum_s7[add_rail] + tw_carry_s7[add_rail] +
          {{(HIGH_W - 1) {1'b0}}, tw_middle_carry_s7[add_rail]};
    end
  end

  integer part_rail;

  always @(posedge clk) begin
    for (part_rail = 0; part_rail < 2; part_rail = part_rail + 1) begin
      tw_low_carry_s6[part_rail]    <= tw_low_sum[part_rail][ROUND_LSB];
      tw_sum_s6[part_rail]          <= tw_sum[part_rail][PROD_W-1:ROUND_LSB];
      tw_carry_s6[part_rail]        <= tw_carry[part_rail][PROD_W-1:ROUND_LSB];
      tw_middle_carry_s7[part_rail] <= tw_middle_sum[part_rail][MIDDLE_W];
      tw_middle_s7[part_rail]       <= tw_middle_sum[part_rail][MIDDLE_W-1:0];
      tw_sum_s7[part_rail]          <= tw_sum_s6[part_rail][PROD_W-1:HIGH_LSB];
      tw_carry_s7[part_rail]        <= tw_carry_s6[part_rail][PROD_W-1:HIGH_LSB];
    end
  end

  // Points that pass exactly
  reg [DATA_W-1:0] tw_re_q[5:7];
  reg [DATA_W-1:0] tw_im_q[5:7];
  reg [7:5] tw_unity_q;
  integer stage;

  always @(posedge clk) begin
    tw_re_q[5] <= tw_re_s4;
    tw_im_q[5] <= tw_im_s4;
    tw_unity_q[5] <= tw_unity_s4;
    for (stage = 6; stage <= 7; stage = stage + 1) begin
      tw_re_q[stage] <= tw_re_q[stage-1];
      tw_im_q[stage] <= tw_im_q[stage-1];
      tw_unity_q[stage] <= tw_unity_q[stage-1];
    end
  end

  // Stage 8 ends with the saturation, or passes the point
  function [DATA_W-1:0] clamp;
    input [ROUND_W-1:0] value;
    begin
      if (value[ROUND_W-1:DATA_W-1] != {(ROUND_W - DATA_W + 1) {value[ROUND_W-1]}}) begin
        clamp = {value[ROUND_W-1], {(DATA_W - 1) {!value[ROUND_W-1]}}};
      end else begin
        clamp = value[DATA_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (tw_unity_q[7]) begin
      tw_out_re <= tw_re_q[7];
      tw_out_im <= tw_im_q[7];
    end else begin
      tw_out_re <= clamp({tw_high_sum[0], tw_middle_s7[0]});
      tw_out_im <= clamp({tw_high_sum[1], tw_middle_s7[1]});
    end
  end

endmodule
