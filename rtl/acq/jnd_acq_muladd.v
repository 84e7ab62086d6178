// Serial multiply-add R = C + A * B on signed integers, 16 bits at a time.
// A has five digits and B three, all but the top one unsigned, so each partial
// product is a 17 x 17 signed multiply. We sum the products of one column of
// the result, emit its low 16 bits and carry the rest into the next column.
// One operation takes about 55 cycles, which the handoff can afford.
module jnd_acq_muladd (
    input wire clk,
    input wire rst_n,

    input  wire          mul_start,
    input  wire [  79:0] mul_a,
    input  wire [  47:0] mul_b,
    input  wire [ 127:0] mul_c,
    output reg           mul_done,
    output reg  [ 127:0] mul_result
);

  localparam integer DIGIT_W = 16;
  localparam integer ACC_W = 40;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SELECT = 3'd1;
  localparam [2:0] ST_MULTIPLY = 3'd2;
  localparam [2:0] ST_ADD = 3'd3;
  localparam [2:0] ST_SHIFT = 3'd4;

  reg [        2:0] state;
  reg [       79:0] operand_a;
  reg [       47:0] operand_b;
  reg [      127:0] addend;
  reg [        2:0] column;
  reg [        2:0] a_index;
  reg signed [DIGIT_W:0] a_digit;
  reg signed [DIGIT_W:0] b_digit;
  reg signed [2*DIGIT_W+1:0] product;
  reg signed [ACC_W-1:0] acc;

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
      state    <= ST_IDLE;
      mul_done <= 1'b0;
      column   <= 3'd0;
      a_index  <= 3'd0;
    end else begin
      mul_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (mul_start) begin
            state   <= ST_SELECT;
            column  <= 3'd0;
            a_index <= 3'd0;
          end
        end
        ST_SELECT: state <= ST_MULTIPLY;
        ST_MULTIPLY: state <= ST_ADD;
        ST_ADD: begin
          if (a_index == a_last) begin
            state <= ST_SHIFT;
          end else begin
            a_index <= a_index + 3'd1;
            state   <= ST_SELECT;
          end
        end
        ST_SHIFT: begin
          if (column == 3'd7) begin
            state    <= ST_IDLE;
            mul_done <= 1'b1;
          end else begin
            column  <= next_column;
            a_index <= (next_column > 3'd2) ? next_column - 3'd2 : 3'd0;
            state   <= (next_column == 3'd7) ? ST_SHIFT : ST_SELECT;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (mul_start) begin
          operand_a <= mul_a;
          operand_b <= mul_b;
          addend    <= mul_c >> DIGIT_W;
          acc       <= {{(ACC_W - DIGIT_W) {1'b0}}, mul_c[DIGIT_W-1:0]};
        end
      end
      ST_SELECT: begin
        a_digit <= digit_a(operand_a, a_index);
        b_digit <= digit_b(operand_b, b_index);
      end
      ST_MULTIPLY: product <= a_digit * b_digit;
      ST_ADD: acc <= acc + {{(ACC_W - 2 * DIGIT_W - 2) {product[2*DIGIT_W+1]}}, product};
      ST_SHIFT: begin
        mul_result <= {acc[DIGIT_W-1:0], mul_result[127:DIGIT_W]};
        acc        <= (acc >>> DIGIT_W) + addend_next;
        addend     <= addend >> DIGIT_W;
      end
      default: ;
    endcase
  end

endmodule
