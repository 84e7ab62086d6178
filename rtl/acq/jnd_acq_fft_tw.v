// Twiddle multiplier between two radix-2^2 pairs, seven cycles long. From the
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
  localparam integer LATENCY = 7;

  // Angles count in 2^15 steps per turn, as the ROM does
  localparam integer ANGLE_W = 15;
  localparam integer ROM_ADDR_W = 13;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = DATA_W + COEF_W;
  localparam integer ROUND_W = PROD_W - (COEF_W - 1);

  // Forward pair k: bit TOP of the position scaled to LOG2N_MAX bits is k1
  localparam integer TOP = LOG2N_MAX - 1 - 2 * PAIR;
  localparam integer FWD_SHIFT = 2 * PAIR + ANGLE_W - LOG2N_MAX;

  // Inverse pair t: blocks of 4^t points, angles in 4^(t+1) steps per turn
  localparam integer BLOCK_LOG2 = 2 * PAIR;
  localparam integer INV_SHIFT = ANGLE_W - BLOCK_LOG2 - 2;
  localparam integer INV_W = BLOCK_LOG2 + 2;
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

  // Exponent
  reg [ANGLE_W-1:0] tw_angle;
  reg tw_used;
  integer bit_index;

  generate
    if (FORWARD != 0) begin : g_forward
      // n3 * (k1 + 2 k2) for positions k1 M/2 + k2 M/4 + n3, M = N / 4^k
      wire [POS_W-1:0] tw_aligned = tw_pos << (SIZE_MAX - tw_log2n);
      wire tw_k1 = tw_aligned[TOP];
      wire tw_k2 = tw_aligned[TOP-1];
      wire [TOP-2:0] tw_n3 = tw_aligned[TOP-2:0];
      wire [TOP:0] tw_exponent = ({2'b00, tw_n3} & {(TOP + 1) {tw_k1}}) +
          ({1'b0, tw_n3, 1'b0} & {(TOP + 1) {tw_k2}});

      always @(*) begin
        tw_used  = (tw_log2n >= FWD_MIN_LOG2N);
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
        tw_used  = (tw_log2n >= INV_MIN_LOG2N);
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
  reg [ROM_ADDR_W-1:0] tw_addr_s2;
  reg tw_unity_s2;
  reg [DATA_W-1:0] tw_re_s2;
  reg [DATA_W-1:0] tw_im_s2;
  wire [ROM_ADDR_W-2:0] tw_residue = tw_angle_s1[ROM_ADDR_W-2:0];
  wire [ROM_ADDR_W-1:0] tw_eighth = {1'b1, {(ROM_ADDR_W - 1) {1'b0}}};

  always @(posedge clk) begin
    tw_octant_s2 <= tw_angle_s1[ANGLE_W-1:ANGLE_W-3];
    tw_addr_s2 <= tw_angle_s1[ANGLE_W-3] ? tw_eighth - {1'b0, tw_residue} : {1'b0, tw_residue};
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

  jnd_acq_twiddle u_rom (
      .clk        (clk),
      .tw_rom_addr(tw_addr_s2),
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

  always @(posedge clk) begin
    tw_cos_s4 <= tw_cos_negate ? -tw_cos_mag : tw_cos_mag;
    tw_sin_s4 <= tw_sin_negate ? -tw_sin_mag : tw_sin_mag;
    tw_unity_s4 <= tw_unity_s3;
    tw_re_s4 <= tw_re_s3;
    tw_im_s4 <= tw_im_s3;
  end

  // Stage 5: products
  reg signed [PROD_W-1:0] tw_re_cos_s5;
  reg signed [PROD_W-1:0] tw_im_sin_s5;
  reg signed [PROD_W-1:0] tw_re_sin_s5;
  reg signed [PROD_W-1:0] tw_im_cos_s5;
  reg tw_unity_s5;
  reg [DATA_W-1:0] tw_re_s5;
  reg [DATA_W-1:0] tw_im_s5;

  always @(posedge clk) begin
    tw_re_cos_s5 <= tw_re_s4 * tw_cos_s4;
    tw_im_sin_s5 <= tw_im_s4 * tw_sin_s4;
    tw_re_sin_s5 <= tw_re_s4 * tw_sin_s4;
    tw_im_cos_s5 <= tw_im_s4 * tw_cos_s4;
    tw_unity_s5  <= tw_unity_s4;
    tw_re_s5     <= tw_re_s4;
    tw_im_s5     <= tw_im_s4;
  end

  // Stage 6: sums; the twiddle magnitude is at most one, so they fit PROD_W bits
  reg signed [PROD_W-1:0] tw_sum_re_s6;
  reg signed [PROD_W-1:0] tw_sum_im_s6;
  reg tw_unity_s6;
  reg [DATA_W-1:0] tw_re_s6;
  reg [DATA_W-1:0] tw_im_s6;

  always @(posedge clk) begin
    tw_sum_re_s6 <= tw_re_cos_s5 - tw_im_sin_s5;
    tw_sum_im_s6 <= tw_re_sin_s5 + tw_im_cos_s5;
    tw_unity_s6  <= tw_unity_s5;
    tw_re_s6     <= tw_re_s5;
    tw_im_s6     <= tw_im_s5;
  end

  // Stage 7: round half up, saturate
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] tw_sum_re = tw_sum_re_s6;
  wire [PROD_W-1:0] tw_sum_im = tw_sum_im_s6;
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
    if (tw_unity_s6) begin
      tw_out_re <= tw_re_s6;
      tw_out_im <= tw_im_s6;
    end else begin
      tw_out_re <= clamp(tw_round_re);
      tw_out_im <= clamp(tw_round_im);
    end
  end

endmodule
