// One radix-2 single-path delay feedback stage with a delay of L points. In
// the first half of every 2L block the input goes into the delay line and the
// line's output leaves; in the second half the butterfly adds the input to the
// stored point, sends the sum on and stores the difference. Odd stages of a
// radix-2^2 pair also rotate the input by -j (forward) or +j (inverse) in one
// quarter of the blocks, which we fold into the choice of add or subtract.
module jnd_acq_fft_bf #(
    parameter integer LOG2N_MAX = 15,
    parameter integer DATA_W = 16,
    parameter integer FORWARD = 1,
    parameter integer STAGE = 0,
    parameter integer SCALE = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       3:0] bf_log2n,
    input  wire              bf_in_valid,
    input  wire              bf_in_start,
    input  wire [DATA_W-1:0] bf_in_re,
    input  wire [DATA_W-1:0] bf_in_im,
    output reg               bf_out_valid,
    output reg               bf_out_start,
    output reg  [DATA_W-1:0] bf_out_re,
    output reg  [DATA_W-1:0] bf_out_im
);

  localparam integer LOG2N_MIN = 12;
  localparam integer POS_W = LOG2N_MAX;
  localparam integer SUM_W = DATA_W + 1;
  localparam integer ROTATE = STAGE % 2;

  // The forward delay shrinks with N, the inverse one is fixed
  localparam integer DELAY_MAX_LOG2 = (FORWARD != 0) ? LOG2N_MAX - 1 - STAGE : STAGE;
  localparam integer DELAY_MIN_LOG2 = (FORWARD == 0) ? STAGE :
      (DELAY_MAX_LOG2 > LOG2N_MAX - LOG2N_MIN) ? DELAY_MAX_LOG2 - (LOG2N_MAX - LOG2N_MIN) : 0;

  localparam [POS_W-1:0] POS_ZERO = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_ONE = {{(POS_W - 1) {1'b0}}, 1'b1};
  localparam [3:0] STAGE_ID = STAGE[3:0];

  // Saturation of a sum to the data width
  function [DATA_W-1:0] clamp;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1] != value[SUM_W-2]) begin
        clamp = {value[SUM_W-1], {(DATA_W - 1) {!value[SUM_W-1]}}};
      end else begin
        clamp = value[DATA_W-1:0];
      end
    end
  endfunction

  // Sum of two operands and a carry of 0 to 2, as a carry-select add: the
  // upper part is added for each carry the lower part can give, and the
  // lower carry picks one. We write the upper adds out as full adders,
  // because synthesis folds a choice between written sums back into one
  // carry chain of SUM_W bits, which missed the clock. The upper add for a
  // carry of two first takes the two in with one row of half adders.
  localparam integer SPLIT = SUM_W / 2;
  localparam integer UPPER_W = SUM_W - SPLIT;
  localparam [UPPER_W-1:0] UPPER_TWO = 2;

  function [UPPER_W-1:0] ripple;
    input [UPPER_W-1:0] x;
    input [UPPER_W-1:0] y;
    input carry_in;
    reg carry;
    integer position;
    begin
      ripple = {UPPER_W{1'b0}};
      carry  = carry_in;
      for (position = 0; position < UPPER_W; position = position + 1) begin
        ripple[position] = x[position] ^ y[position] ^ carry;
        carry = (x[position] & y[position]) | (x[position] & carry) | (y[position] & carry);
      end
    end
  endfunction

  function [SUM_W-1:0] add_select;
    input [SUM_W-1:0] x;
    input [SUM_W-1:0] y;
    input [1:0] carry_in;
    reg [  SPLIT+1:0] lower;
    reg [UPPER_W-1:0] x_upper;
    reg [UPPER_W-1:0] y_upper;
    reg [UPPER_W-1:0] upper_zero;
    reg [UPPER_W-1:0] upper_one;
    reg [UPPER_W-1:0] upper_two;
    begin
      lower = {2'b00, x[SPLIT-1:0]} + {2'b00, y[SPLIT-1:0]} + {{SPLIT{1'b0}}, carry_in};
      x_upper = x[SUM_W-1:SPLIT];
      y_upper = y[SUM_W-1:SPLIT];
      upper_zero = ripple(x_upper, y_upper, 1'b0);
      upper_one = ripple(x_upper, y_upper, 1'b1);
      upper_two = ripple(
          x_upper ^ y_upper ^ UPPER_TWO,
          ((x_upper & y_upper) | ((x_upper | y_upper) & UPPER_TWO)) << 1,
          1'b0
      );
      case (lower[SPLIT+1:SPLIT])
        2'd0: add_select = {upper_zero, lower[SPLIT-1:0]};
        2'd1: add_select = {upper_one, lower[SPLIT-1:0]};
        default: add_select = {upper_two, lower[SPLIT-1:0]};
      endcase
    end
  endfunction

  // a + b or a - b, with b given as the operand (b, or b inverted with
  // subtract set), saturated in a growth stage, or halved with convergent
  // rounding in a halving stage. The halving adds the upper bits with a carry
  // of up to two, made from the two low bits, so it takes one add. A sum of
  // 2^DATA_W - 1, reached when the subtrahend is the most negative value,
  // rounds up past the largest value and saturates.
  function [DATA_W-1:0] butterfly;
    input [DATA_W-1:0] a;
    input [DATA_W-1:0] operand;
    input subtract;
    reg carry_low;
    reg sum_low;
    reg round_up;
    begin
      if (SCALE != 0) begin
        carry_low = (a[0] & operand[0]) | (a[0] & subtract) | (operand[0] & subtract);
        sum_low = a[0] ^ operand[0] ^ subtract;
        round_up = sum_low & (a[1] ^ operand[1] ^ carry_low);
        butterfly = clamp(
            add_select(
                {
                  {2{a[DATA_W-1]}}, a[DATA_W-1:1]
                },
                {
                  {2{operand[DATA_W-1]}}, operand[DATA_W-1:1]
                },
                {
                  carry_low & round_up, carry_low ^ round_up
                })
        );
      end else begin
        butterfly =
            clamp(add_select({a[DATA_W-1], a}, {operand[DATA_W-1], operand}, {1'b0, subtract}));
      end
    end
  endfunction

  // Delay of this frame size, one-hot, zero when the stage is not used. We
  // register it here to keep the size off every stage's critical path. The
  // first point of a frame can reach stage 0 in the cycle that the size takes
  // effect, so stage 0 may treat that one point with the old size. At position
  // 0 the stage only passes out a stored point, which belongs to no frame, and
  // stores the input, so the old size touches nothing of the new frame.
  wire bf_bypass_next = (bf_log2n <= STAGE_ID);
  wire [3:0] bf_delay_log2 = (FORWARD != 0) ? bf_log2n - 4'd1 - STAGE_ID : STAGE_ID;
  wire [POS_W-1:0] bf_delay_next = bf_bypass_next ? POS_ZERO : (POS_ONE << bf_delay_log2);
  reg bf_bypass;
  reg [POS_W-1:0] bf_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_bypass <= 1'b0;
      bf_delay  <= POS_ONE << DELAY_MAX_LOG2;
    end else begin
      bf_bypass <= bf_bypass_next;
      bf_delay  <= bf_delay_next;
    end
  end

  // Position in the frame, and the block half, rotation quarter and end of
  // the first block for the next point, made a point ahead; a point that
  // starts a frame is at position 0, where all three are clear
  reg [POS_W-1:0] bf_pos_q;
  reg bf_second_q;
  reg bf_quarter_q;
  reg bf_at_delay_q;
  reg bf_pending_q;
  wire [POS_W-1:0] bf_pos = bf_in_start ? POS_ZERO : bf_pos_q;
  wire [POS_W-1:0] bf_pos_next = bf_pos + POS_ONE;
  wire [POS_W-1:0] bf_quarter_bit = (FORWARD != 0) ? bf_delay << 1 : bf_delay >> 1;
  wire bf_second = !bf_in_start && bf_second_q;
  // Even stages turn nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire bf_rotate = (ROTATE != 0) && !bf_in_start && bf_quarter_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // The output frame starts L points after the input frame
  wire bf_start_out = bf_bypass ? bf_in_start : (bf_pending_q && !bf_in_start && bf_at_delay_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_pos_q      <= POS_ZERO;
      bf_second_q   <= 1'b0;
      bf_quarter_q  <= 1'b0;
      bf_at_delay_q <= 1'b0;
      bf_pending_q  <= 1'b0;
    end else if (bf_in_valid) begin
      bf_pos_q      <= bf_pos_next;
      bf_second_q   <= |(bf_pos_next & bf_delay);
      bf_quarter_q  <= |(bf_pos_next & bf_quarter_bit);
      bf_at_delay_q <= (bf_pos_next == bf_delay);
      if (bf_in_start && !bf_bypass) begin
        bf_pending_q <= 1'b1;
      end else if (bf_start_out) begin
        bf_pending_q <= 1'b0;
      end
    end
  end

  // Input register of an odd stage. The point is turned here, and its rail
  // inverted when it is subtracted in the sum, so that the butterfly cycle
  // holds only the add, the saturation and the choice of outputs. A turn,
  // a 29-bit butterfly and its control in one cycle missed the clock. The
  // turn only acts in the second half, so a stored or bypassed point passes
  // unchanged. An even stage turns nothing and needs no such register.
  wire bf_valid_p;
  wire bf_start_p;
  wire bf_second_p;
  wire bf_sub_re_p;
  wire bf_sub_im_p;
  wire [DATA_W-1:0] bf_operand_re_p;
  wire [DATA_W-1:0] bf_operand_im_p;

  generate
    if (ROTATE != 0) begin : g_input_register
      wire turn = bf_second && bf_rotate;
      wire sub_re = turn && (FORWARD == 0);
      wire sub_im = turn && (FORWARD != 0);
      wire [DATA_W-1:0] turned_re = turn ? bf_in_im : bf_in_re;
      wire [DATA_W-1:0] turned_im = turn ? bf_in_re : bf_in_im;
      reg valid_q;
      reg start_q;
      reg second_q;
      reg sub_re_q;
      reg sub_im_q;
      reg [DATA_W-1:0] operand_re_q;
      reg [DATA_W-1:0] operand_im_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          start_q <= 1'b0;
        end else begin
          valid_q <= bf_in_valid;
          start_q <= bf_in_valid && bf_start_out;
        end
      end

      always @(posedge clk) begin
        if (bf_in_valid) begin
          second_q     <= bf_second;
          sub_re_q     <= sub_re;
          sub_im_q     <= sub_im;
          operand_re_q <= turned_re ^ {DATA_W{sub_re}};
          operand_im_q <= turned_im ^ {DATA_W{sub_im}};
        end
      end

      assign bf_valid_p      = valid_q;
      assign bf_start_p      = start_q;
      assign bf_second_p     = second_q;
      assign bf_sub_re_p     = sub_re_q;
      assign bf_sub_im_p     = sub_im_q;
      assign bf_operand_re_p = operand_re_q;
      assign bf_operand_im_p = operand_im_q;
    end else begin : g_input_direct
      assign bf_valid_p      = bf_in_valid;
      assign bf_start_p      = bf_in_valid && bf_start_out;
      assign bf_second_p     = bf_second;
      assign bf_sub_re_p     = 1'b0;
      assign bf_sub_im_p     = 1'b0;
      assign bf_operand_re_p = bf_in_re;
      assign bf_operand_im_p = bf_in_im;
    end
  endgenerate

  // Delay line
  wire [2*DATA_W-1:0] bf_stored;
  wire [2*DATA_W-1:0] bf_store;

  jnd_acq_fft_delay #(
      .POINT_W       (2 * DATA_W),
      .DELAY_MAX_LOG2(DELAY_MAX_LOG2),
      .DELAY_MIN_LOG2(DELAY_MIN_LOG2),
      .DELAY_W       (POS_W)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .dl_delay(bf_delay),
      .dl_push (bf_valid_p && !bf_bypass),
      .dl_din  (bf_store),
      .dl_dout (bf_stored)
  );

  // Butterfly
  wire [DATA_W-1:0] bf_a_re = bf_stored[DATA_W-1:0];
  wire [DATA_W-1:0] bf_a_im = bf_stored[2*DATA_W-1:DATA_W];

  wire [DATA_W-1:0] bf_sum_re = butterfly(bf_a_re, bf_operand_re_p, bf_sub_re_p);
  wire [DATA_W-1:0] bf_sum_im = butterfly(bf_a_im, bf_operand_im_p, bf_sub_im_p);
  wire [DATA_W-1:0] bf_diff_re = butterfly(bf_a_re, ~bf_operand_re_p, !bf_sub_re_p);
  wire [DATA_W-1:0] bf_diff_im = butterfly(bf_a_im, ~bf_operand_im_p, !bf_sub_im_p);

  assign bf_store = bf_second_p ? {bf_diff_im, bf_diff_re} : {bf_operand_im_p, bf_operand_re_p};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_out_valid <= 1'b0;
      bf_out_start <= 1'b0;
    end else begin
      bf_out_valid <= bf_valid_p;
      bf_out_start <= bf_start_p;
    end
  end

  always @(posedge clk) begin
    if (bf_valid_p) begin
      if (bf_bypass) begin
        bf_out_re <= bf_operand_re_p;
        bf_out_im <= bf_operand_im_p;
      end else if (bf_second_p) begin
        bf_out_re <= bf_sum_re;
        bf_out_im <= bf_sum_im;
      end else begin
        bf_out_re <= bf_a_re;
        bf_out_im <= bf_a_im;
      end
    end
  end

endmodule
