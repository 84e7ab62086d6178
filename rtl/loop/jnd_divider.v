// Pipelined restoring divider for the normalized early-minus-late.
// It returns sign(num) * min(floor(|num| * 2^15 / den), 32767), and 0 for a
// zero divisor. One quotient bit is resolved per stage with a single 33-bit
// compare-subtract, and |num| must not exceed den.
module jnd_divider (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        div_in_valid,
    input  wire [31:0] div_in_num,
    input  wire [31:0] div_in_den,
    output wire        div_out_valid,
    output wire [15:0] div_out_quot
);

  localparam integer QUOT_BITS = 16;
  localparam integer STAGES = QUOT_BITS + 2;

  reg [STAGES-1:0] div_valid_q;

  reg [32:0] div_rem_q[0:QUOT_BITS];
  reg [31:0] div_den_q[0:QUOT_BITS];
  reg [QUOT_BITS-1:0] div_quot_q[0:QUOT_BITS];
  reg div_neg_q[0:QUOT_BITS];
  reg div_zero_q[0:QUOT_BITS];
  reg [15:0] div_out_q;

  // Valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q <= {STAGES{1'b0}};
    end else begin
      div_valid_q <= {div_valid_q[STAGES-2:0], div_in_valid};
    end
  end

  // Magnitude of the numerator
  always @(posedge clk) begin
    div_rem_q[0]  <= {1'b0, (div_in_num[31] ? (~div_in_num + 32'd1) : div_in_num)};
    div_den_q[0]  <= div_in_den;
    div_quot_q[0] <= {QUOT_BITS{1'b0}};
    div_neg_q[0]  <= div_in_num[31];
    div_zero_q[0] <= (div_in_den == 32'd0);
  end

  // Quotient bits, most significant first
  genvar stage;
  generate
    for (stage = 0; stage < QUOT_BITS; stage = stage + 1) begin : g_stage
      wire [33:0] trial = {1'b0, div_rem_q[stage]} - {2'b00, div_den_q[stage]};
      wire        take = !trial[33];
      // The remainder stays below the divisor, so bit 32 is always clear here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [32:0] rem_next = take ? trial[32:0] : div_rem_q[stage];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        div_rem_q[stage+1]  <= {rem_next[31:0], 1'b0};
        div_den_q[stage+1]  <= div_den_q[stage];
        div_quot_q[stage+1] <= {div_quot_q[stage][QUOT_BITS-2:0], take};
        div_neg_q[stage+1]  <= div_neg_q[stage];
        div_zero_q[stage+1] <= div_zero_q[stage];
      end
    end
  endgenerate

  // Clamp and sign
  wire [15:0] div_clamped = div_zero_q[QUOT_BITS] ? 16'd0 :
      (div_quot_q[QUOT_BITS][15] ? 16'd32767 : div_quot_q[QUOT_BITS]);

  always @(posedge clk) begin
    div_out_q <= div_neg_q[QUOT_BITS] ? (~div_clamped + 16'd1) : div_clamped;
  end

  assign div_out_valid = div_valid_q[STAGES-1];
  assign div_out_quot  = div_out_q;

endmodule
