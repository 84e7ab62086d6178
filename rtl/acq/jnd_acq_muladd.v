// Serial multiply-add R = C + A * B on signed integers, 16 bits at a time.
// A has five digits and B three, all but the top one unsigned, so each partial
// product is a 17 x 17 signed multiply. We sum the products of one column of
// the result, emit its low 16 bits and carry the rest into the next column.
// One operation takes about 100 cycles, which the handoff can afford.
module jnd_acq_muladd (
    input wire clk,
    input wire rst_n,

    input  wire         mul_start,
    input  wire [ 79:0] mul_a,
    input  wire [ 47:0] mul_b,
    input  wire [127:0] mul_c,
    output reg          mul_done,
    output reg  [127:0] mul_result
);

  localparam integer DIGIT_W = 16;
  localparam integer ACC_W = 40;
  localparam integer HALF_W = 20;
  localparam integer PRODUCT_W = 2 * DIGIT_W + 2;
  localparam integer BYTE_W = 8;

  // One-hot states, so that the accumulator's source is picked by one flop
  localparam integer S_IDLE = 0;
  localparam integer S_SELECT = 1;
  localparam integer S_MULTIPLY = 2;
  localparam integer S_CROSS = 3;
  localparam integer S_JOIN = 4;
  localparam integer S_ADD_LOW = 5;
  localparam integer S_ADD_HIGH = 6;
  localparam integer S_SHIFT = 7;
  localparam integer STATES = 8;
  localparam [STATES-1:0] ONE = {{(STATES - 1) {1'b0}}, 1'b1};

  reg [STATES-1:0] state;
  reg [      79:0] operand_a;
  reg [      47:0] operand_b;
  reg [     127:0] addend;
  reg [       2:0] column;
  reg [       2:0] a_index;
  reg signed [DIGIT_W:0] a_digit;
  reg signed [DIGIT_W:0] b_digit;
  reg        [        15:0] part_low_low;
  reg signed [        17:0] part_low_high;
  reg signed [        17:0] part_high_low;
  reg signed [        17:0] part_high_high;
  reg signed [        18:0] part_cross;
  reg        [PRODUCT_W-1:0] part_outer;
  reg signed [PRODUCT_W-1:0] product;
  reg signed [ACC_W-1:0] acc;
  reg add_carry;

  // Column c takes A digits max(0, c-2) to min(c, 4)
  wire [2:0] a_last = (column > 3'd4) ? 3'd4 : column;
  wire [2:0] b_index = column - a_index;
  wire [2:0] next_column = column + 3'd1;

  function signed [DIGIT_W:0] digit_a;
    input [79:0] value;
    input [2:0] index;
    begin
      case (index)
        3'd0: digit_a = {1'b0, value[15:0]};
        3'd1: digit_a = {1'b0, value[31:16]};
        3'd2: digit_a = {1'b0, value[47:32]};
        3'd3: digit_a = {1'b0, value[63:48]};
        default: digit_a = {value[79], value[79:64]};
      endcase
    end
  endfunction

  function signed [DIGIT_W:0] digit_b;
    input [47:0] value;
    input [2:0] index;
    begin
      case (index)
        3'd0: digit_b = {1'b0, value[15:0]};
        3'd1: digit_b = {1'b0, value[31:16]};
        default: digit_b = {value[47], value[47:32]};
      endcase
    end
  endfunction

  // The next addend digit; the top one is signed
  wire signed [ACC_W-1:0] addend_next = (next_column == 3'd7) ?
      {{(ACC_W - DIGIT_W) {addend[DIGIT_W-1]}}, addend[DIGIT_W-1:0]} :
      {{(ACC_W - DIGIT_W) {1'b0}}, addend[DIGIT_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ONE << S_IDLE;
      mul_done <= 1'b0;
      column   <= 3'd0;
      a_index  <= 3'd0;
    end else begin
      mul_done <= 1'b0;
      if (state[S_IDLE]) begin
        if (mul_start) begin
          state   <= ONE << S_SELECT;
          column  <= 3'd0;
          a_index <= 3'd0;
        end
      end
      if (state[S_SELECT]) begin
        state <= ONE << S_MULTIPLY;
      end
      if (state[S_MULTIPLY]) begin
        state <= ONE << S_CROSS;
      end
      if (state[S_CROSS]) begin
        state <= ONE << S_JOIN;
      end
      if (state[S_JOIN]) begin
        state <= ONE << S_ADD_LOW;
      end
      if (state[S_ADD_LOW]) begin
        state <= ONE << S_ADD_HIGH;
      end
      if (state[S_ADD_HIGH]) begin
        if (a_index == a_last) begin
          state <= ONE << S_SHIFT;
        end else begin
          a_index <= a_index + 3'd1;
          state   <= ONE << S_SELECT;
        end
      end
      if (state[S_SHIFT]) begin
        if (column == 3'd7) begin
          state    <= ONE << S_IDLE;
          mul_done <= 1'b1;
        end else begin
          column  <= next_column;
          a_index <= (next_column > 3'd2) ? next_column - 3'd2 : 3'd0;
          state   <= (next_column == 3'd7) ? (ONE << S_SHIFT) : (ONE << S_SELECT);
        end
      end
    end
  end

  // Datapath: a 17 x 17 product from four byte products of the digits, then
  // the accumulator in two halves of 20 bits, because neither the product
  // nor a 40-bit add fitted in one cycle. The high bytes (9 bits with the
  // sign) are signed, the low bytes unsigned.
  always @(posedge clk) begin
    if (state[S_IDLE] && mul_start) begin
      operand_a <= mul_a;
      operand_b <= mul_b;
      addend    <= mul_c >> DIGIT_W;
      acc       <= {{(ACC_W - DIGIT_W) {1'b0}}, mul_c[DIGIT_W-1:0]};
    end
    if (state[S_SELECT]) begin
      a_digit <= digit_a(operand_a, a_index);
      b_digit <= digit_b(operand_b, b_index);
    end
    if (state[S_MULTIPLY]) begin
      part_low_low   <= a_digit[BYTE_W-1:0] * b_digit[BYTE_W-1:0];
      part_low_high  <= $signed({1'b0, a_digit[BYTE_W-1:0]}) * $signed(b_digit[DIGIT_W:BYTE_W]);
      part_high_low  <= $signed(a_digit[DIGIT_W:BYTE_W]) * $signed({1'b0, b_digit[BYTE_W-1:0]});
      part_high_high <= $signed(a_digit[DIGIT_W:BYTE_W]) * $signed(b_digit[DIGIT_W:BYTE_W]);
    end
    if (state[S_CROSS]) begin
      part_cross <= {part_low_high[17], part_low_high} + {part_high_low[17], part_high_low};
      part_outer <= {part_high_high, part_low_low};
    end
    if (state[S_JOIN]) begin
      product <= part_outer + {{(PRODUCT_W - 27) {part_cross[18]}}, part_cross, 8'd0};
    end
    if (state[S_ADD_LOW]) begin
      {add_carry, acc[HALF_W-1:0]} <= {1'b0, acc[HALF_W-1:0]} + {1'b0, product[HALF_W-1:0]};
    end
    if (state[S_ADD_HIGH]) begin
      acc[ACC_W-1:HALF_W] <= acc[ACC_W-1:HALF_W] +
          {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product[PRODUCT_W-1:HALF_W]} +
          {{(ACC_W - HALF_W - 1) {1'b0}}, add_carry};
    end
    if (state[S_SHIFT]) begin
      mul_result <= {acc[DIGIT_W-1:0], mul_result[127:DIGIT_W]};
      acc        <= (acc >>> DIGIT_W) + addend_next;
      addend     <= addend >> DIGIT_W;
    end
  end

endmodule
