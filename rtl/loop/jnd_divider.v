// Pipelined restoring divider for the normalized early-minus-late.
// It returns sign(num) * min(floor(|num| * 2^15 / den), 32767), and 0 for a
// zero divisor. One quotient bit is resolved every two cycles by a 33-bit
// compare-subtract split into a low and a high half, and |num| must not exceed
// den. The latency is 34 cycles.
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
  localparam integer STAGES = 2 * QUOT_BITS + 2;

  reg [STAGES-1:0] div_valid_q;

  reg [32:0] div_rem_q[0:QUOT_BITS];
  reg [31:0] div_den_q[0:QUOT_BITS];
  reg [QUOT_BITS-1:0] div_quot_q[0:QUOT_BITS];
  reg div_neg_q[0:QUOT_BITS];
  reg div_zero_q[0:QUOT_BITS];
  reg [15:0] div_out_q;

  // Half-way registers of each quotient bit
  reg [17:0] div_low_q[0:QUOT_BITS-1];
  reg [32:0] div_rem_mid_q[0:QUOT_BITS-1];
  reg [31:0] div_den_mid_q[0:QUOT_BITS-1];
  reg [QUOT_BITS-1:0] div_quot_mid_q[0:QUOT_BITS-1];
  reg div_neg_mid_q[0:QUOT_BITS-1];
  reg div_zero_mid_q[0:QUOT_BITS-1];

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
  // The trial difference rem - den is rem + ~den + 1 over 33 bits, and its
  // carry out says rem >= den. The low 17 bits are added in the first cycle
  // and the high 16 bits with the carry in the second, because a whole 33-bit
  // compare-subtract with its select did not meet the clock at the slow corner.
  genvar stage;
  generate
    for (stage = 0; stage < QUOT_BITS; stage = stage + 1) begin : g_stage
      wire [16:0] den_low_inv = ~div_den_q[stage][16:0];

      // Low half
      always @(posedge clk) begin
        div_low_q[stage]      <= {1'b0, div_rem_q[stage][16:0]} + {1'b0, den_low_inv} + 18'd1;
        div_rem_mid_q[stage]  <= div_rem_q[stage];
        div_den_mid_q[stage]  <= div_den_q[stage];
        div_quot_mid_q[stage] <= div_quot_q[stage];
        div_neg_mid_q[stage]  <= div_neg_q[stage];
        div_zero_mid_q[stage] <= div_zero_q[stage];
      end

      // High half, compare and restore
      wire [15:0] den_high_inv = ~{1'b0, div_den_mid_q[stage][31:17]};
      wire [16:0] high = {1'b0, div_rem_mid_q[stage][32:17]} + {1'b0, den_high_inv} +
          {16'd0, div_low_q[stage][17]};
      wire take = high[16];
      // The remainder stays below the divisor, so bit 32 is always clear here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [32:0] rem_next = take ? {high[15:0], div_low_q[stage][16:0]} : div_rem_mid_q[stage];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        div_rem_q[stage+1]  <= {rem_next[31:0], 1'b0};
        div_den_q[stage+1]  <= div_den_mid_q[stage];
        div_quot_q[stage+1] <= {div_quot_mid_q[stage][QUOT_BITS-2:0], take};
        div_neg_q[stage+1]  <= div_neg_mid_q[stage];
        div_zero_q[stage+1] <= div_zero_mid_q[stage];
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
