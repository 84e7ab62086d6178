// Twiddle multiplier between two radix-2^2 pairs, nine cycles long. From the
// point's position in the frame we form its twiddle exponent, fold the angle
// into the first eighth of the circle, read cosine and sine from the ROM and
// unfold them, then multiply, add and round. Points whose exponent is zero,
// and all points while the pair is not used at this frame size, pass exactly.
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
  localparam integer LATENCY = 9;

  // Angles count in 2^15 steps per turn, as the ROM does
  localparam integer ANGLE_W = 15;
  localparam integer ROM_ADDR_W = 13;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = DATA_W + COEF_W;
  localparam integer MULT_W = DATA_W + 2;
  localparam integer NIBBLE_W = DATA_W + 4;
  localparam integer BYTE_W = DATA_W + 8;
  localparam integer CROSS_W = DATA_W + 9;
  localparam integer ROUND_W = PROD_W - (COEF_W - 1);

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

  // Stage 4: unfold the octant into cos and sin of the whole angle. Octants
  // 1, 2, 5 and 6 swap the two, 2 to 5 negate the cosine and 4 to 7 the sine.
  // The forward transform multiplies by cos - j sin, the inverse by cos + j sin.
  wire tw_swap = tw_octant_s3[0] ^ tw_octant_s3[1];
  wire tw_cos_negate = tw_octant_s3[1] ^ tw_octant_s3[2];
  wire tw_sin_negate = tw_octant_s3[2] ^ (FORWARD != 0);
  wire signed [COEF_W-1:0] tw_cos_mag = {1'b0, tw_swap ? tw_rom_sin : tw_rom_cos};
  wire signed [COEF_W-1:0] tw_sin_mag = {1'b0, tw_swap ? tw_rom_cos : tw_rom_sin};
  reg signed [COEF_W-1:0] tw_cos_s4;
  reg signed [COEF_W-1:0] tw_sin_s4;
  reg tw_unity_s4;
  reg signed [DATA_W-1:0] tw_re_s4;
  reg signed [DATA_W-1:0] tw_im_s4;
  reg [MULT_W-1:0] tw_re3_s4;
  reg [MULT_W-1:0] tw_im3_s4;
  wire [MULT_W-1:0] tw_re_wide = {{2{tw_re_s3[DATA_W-1]}}, tw_re_s3};
  wire [MULT_W-1:0] tw_im_wide = {{2{tw_im_s3[DATA_W-1]}}, tw_im_s3};

  always @(posedge clk) begin
    tw_cos_s4 <= tw_cos_negate ? -tw_cos_mag : tw_cos_mag;
    tw_sin_s4 <= tw_sin_negate ? -tw_sin_mag : tw_sin_mag;
    tw_unity_s4 <= tw_unity_s3;
    tw_re_s4 <= tw_re_s3;
    tw_im_s4 <= tw_im_s3;
    tw_re3_s4 <= tw_re_wide + {tw_re_wide[MULT_W-2:0], 1'b0};
    tw_im3_s4 <= tw_im_wide + {tw_im_wide[MULT_W-2:0], 1'b0};
  end

  // Stages 5 to 8: the four products and their sums. Each coefficient is
  // split into nibbles, so stage 5 holds sixteen data-by-nibble products,
  // stage 6 the byte products, stage 7 the byte sums of the real and imaginary
  // parts and stage 8 the whole sums. A nibble product adds two multiples of
  // the data picked from 0, 1, 2 and 3 times it by two coefficient bits each,
  // with 3 times the data made in stage 4. A 16 by 16 product in one cycle, and
  // a 16 by 4 one built by synthesis, missed the clock at the slow corner. The
  // products are re*cos, im*sin, re*sin and im*cos, in that order.
  reg signed [NIBBLE_W-1:0] tw_nibble_s5[0:15];
  reg signed [BYTE_W-1:0] tw_byte_s6[0:7];
  reg signed [CROSS_W-1:0] tw_cross_s7[0:3];
  reg signed [PROD_W-1:0] tw_sum_re_s8;
  reg signed [PROD_W-1:0] tw_sum_im_s8;
  reg [DATA_W-1:0] tw_re_q[5:8];
  reg [DATA_W-1:0] tw_im_q[5:8];
  reg [8:5] tw_unity_q;
  integer product;
  integer nibble;

  wire [MULT_W-1:0] tw_once[0:3];
  wire [MULT_W-1:0] tw_thrice[0:3];
  wire [COEF_W-1:0] tw_coef[0:3];

  assign tw_once[0]   = {{2{tw_re_s4[DATA_W-1]}}, tw_re_s4};
  assign tw_once[1]   = {{2{tw_im_s4[DATA_W-1]}}, tw_im_s4};
  assign tw_once[2]   = {{2{tw_re_s4[DATA_W-1]}}, tw_re_s4};
  assign tw_once[3]   = {{2{tw_im_s4[DATA_W-1]}}, tw_im_s4};
  assign tw_thrice[0] = tw_re3_s4;
  assign tw_thrice[1] = tw_im3_s4;
  assign tw_thrice[2] = tw_re3_s4;
  assign tw_thrice[3] = tw_im3_s4;
  assign tw_coef[0]   = tw_cos_s4;
  assign tw_coef[1]   = tw_sin_s4;
  assign tw_coef[2]   = tw_sin_s4;
  assign tw_coef[3]   = tw_cos_s4;

  // Data times a two-bit digit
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

  // Data times a nibble; the top nibble of the coefficient is signed, so its
  // upper digit is -2 or -1 when bit 3 is set, taken as the complement plus
  // a carry into bit 2
  function [NIBBLE_W-1:0] nibble_product;
    input [MULT_W-1:0] once;
    input [MULT_W-1:0] thrice;
    input [3:0] bits;
    input top;
    reg [MULT_W-1:0] low;
    reg [MULT_W-1:0] high;
    reg negate;
    reg [NIBBLE_W-3:0] upper;
    begin
      negate = top && bits[3];
      low = multiple(once, thrice, bits[1:0]);
      if (top) begin
        high = multiple(once, thrice, {!bits[2] && bits[3], bits[2]}) ^ {MULT_W{negate}};
      end else begin
        high = multiple(once, thrice, bits[3:2]);
      end
      upper = {{2{low[MULT_W-1]}}, low[MULT_W-1:2]} + high + {{(NIBBLE_W - 3) {1'b0}}, negate};
      nibble_product = {upper, low[1:0]};
    end
  endfunction

  // Nibble products
  always @(posedge clk) begin
    for (product = 0; product < 4; product = product + 1) begin
      for (nibble = 0; nibble < 4; nibble = nibble + 1) begin
        tw_nibble_s5[4*product+nibble] <= nibble_product(
            tw_once[product], tw_thrice[product], tw_coef[product][4*nibble+:4], nibble == 3);
      end
    end
  end

  // Byte products
  always @(posedge clk) begin
    for (product = 0; product < 8; product = product + 1) begin
      tw_byte_s6[product] <= {{4{tw_nibble_s5[2*product][NIBBLE_W-1]}}, tw_nibble_s5[2*product]} +
          {tw_nibble_s5[2*product+1], 4'd0};
    end
  end

  // Byte sums: real part re*cos - im*sin, imaginary part re*sin + im*cos
  always @(posedge clk) begin
    tw_cross_s7[0] <= {tw_byte_s6[0][BYTE_W-1], tw_byte_s6[0]} - {tw_byte_s6[2][BYTE_W-1], tw_byte_s6[2]};
    tw_cross_s7[1] <= {tw_byte_s6[1][BYTE_W-1], tw_byte_s6[1]} - {tw_byte_s6[3][BYTE_W-1], tw_byte_s6[3]};
    tw_cross_s7[2] <= {tw_byte_s6[4][BYTE_W-1], tw_byte_s6[4]} + {tw_byte_s6[6][BYTE_W-1], tw_byte_s6[6]};
    tw_cross_s7[3] <= {tw_byte_s6[5][BYTE_W-1], tw_byte_s6[5]} + {tw_byte_s6[7][BYTE_W-1], tw_byte_s6[7]};
  end

  // Whole sums; the twiddle magnitude is at most one, so they fit PROD_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W:0] tw_whole_re = {{(PROD_W + 1 - CROSS_W) {tw_cross_s7[0][CROSS_W-1]}}, tw_cross_s7[0]} +
      {tw_cross_s7[1], 8'd0};
  wire [PROD_W:0] tw_whole_im = {{(PROD_W + 1 - CROSS_W) {tw_cross_s7[2][CROSS_W-1]}}, tw_cross_s7[2]} +
      {tw_cross_s7[3], 8'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    tw_sum_re_s8 <= tw_whole_re[PROD_W-1:0];
    tw_sum_im_s8 <= tw_whole_im[PROD_W-1:0];
  end

  // Points that pass exactly
  always @(posedge clk) begin
    tw_re_q[5] <= tw_re_s4;
    tw_im_q[5] <= tw_im_s4;
    tw_unity_q[5] <= tw_unity_s4;
    for (product = 6; product <= 8; product = product + 1) begin
      tw_re_q[product] <= tw_re_q[product-1];
      tw_im_q[product] <= tw_im_q[product-1];
      tw_unity_q[product] <= tw_unity_q[product-1];
    end
  end

  // Stage 9: round half up, saturate
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] tw_sum_re = tw_sum_re_s8;
  wire [PROD_W-1:0] tw_sum_im = tw_sum_im_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUND_W-1:0] tw_round_re = tw_sum_re[PROD_W-1:COEF_W-1] +
      {{(ROUND_W - 1) {1'b0}}, tw_sum_re[COEF_W-2]};
  wire [ROUND_W-1:0] tw_round_im = tw_sum_im[PROD_W-1:COEF_W-1] +
      {{(ROUND_W - 1) {1'b0}}, tw_sum_im[COEF_W-2]};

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
    if (tw_unity_q[8]) begin
      tw_out_re <= tw_re_q[8];
      tw_out_im <= tw_im_q[8];
    end else begin
      tw_out_re <= clamp(tw_round_re);
      tw_out_im <= clamp(tw_round_im);
    end
  end

endmodule
