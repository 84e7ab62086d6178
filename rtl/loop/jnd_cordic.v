// Vectoring CORDIC, 16 iterations, one vector per cycle, 33 cycles of latency.
// We rotate the vector into the right half-plane first and then drive y to zero,
// summing the binary angles of each micro-rotation. The magnitude keeps the
// CORDIC gain, because the loop only uses it in ratios. Inputs must lie within
// plus or minus 2^29 so that no stage overflows 32 bits.
module jnd_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cordic_in_valid,
    input  wire [31:0] cordic_in_x,
    input  wire [31:0] cordic_in_y,
    output wire        cordic_out_valid,
    output wire [31:0] cordic_out_mag,
    output wire [31:0] cordic_out_ang
);

  localparam integer ITERATIONS = 16;

  // Arctangent table, a full cycle is 2^32
  function [31:0] atan_step;
    input integer index;
    begin
      case (index)
        0: atan_step = 32'd536870912;
        1: atan_step = 32'd316933406;
        2: atan_step = 32'd167458907;
        3: atan_step = 32'd85004756;
        4: atan_step = 32'd42667331;
        5: atan_step = 32'd21354465;
        6: atan_step = 32'd10679838;
        7: atan_step = 32'd5340245;
        8: atan_step = 32'd2670163;
        9: atan_step = 32'd1335087;
        10: atan_step = 32'd667544;
        11: atan_step = 32'd333772;
        12: atan_step = 32'd166886;
        13: atan_step = 32'd83443;
        14: atan_step = 32'd41722;
        default: atan_step = 32'd20861;
      endcase
    end
  endfunction

  localparam integer LATENCY = 2 * ITERATIONS + 1;

  reg         [LATENCY-1:0] cordic_valid_q;
  reg signed  [       31:0] cordic_x_q                 [  0:ITERATIONS];
  reg signed  [       31:0] cordic_y_q                 [  0:ITERATIONS];
  reg         [       31:0] cordic_z_q                 [  0:ITERATIONS];

  // Half-way registers of each micro-rotation
  reg         [       16:0] cordic_x_lo_q              [0:ITERATIONS-1];
  reg         [       16:0] cordic_y_lo_q              [0:ITERATIONS-1];
  reg         [       16:0] cordic_z_lo_q              [0:ITERATIONS-1];
  reg         [       15:0] cordic_x_hi_q              [0:ITERATIONS-1];
  reg         [       15:0] cordic_y_hi_q              [0:ITERATIONS-1];
  reg         [       15:0] cordic_z_hi_q              [0:ITERATIONS-1];
  reg                       cordic_neg_q               [0:ITERATIONS-1];

  wire signed [       31:0] cordic_in_xs = cordic_in_x;
  wire signed [       31:0] cordic_in_ys = cordic_in_y;

  // Valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {LATENCY{1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[LATENCY-2:0], cordic_in_valid};
    end
  end

  // Half-plane rotation
  always @(posedge clk) begin
    if (cordic_in_xs < 0) begin
      cordic_x_q[0] <= -cordic_in_xs;
      cordic_y_q[0] <= -cordic_in_ys;
      cordic_z_q[0] <= 32'h8000_0000;
    end else begin
      cordic_x_q[0] <= cordic_in_xs;
      cordic_y_q[0] <= cordic_in_ys;
      cordic_z_q[0] <= 32'd0;
    end
  end

  // Micro-rotations
  // Each one takes two cycles: the low 16 bits of the three sums with their
  // carries, then the high 16 bits. A subtraction is an add of the inverted
  // operand with a carry in, so one adder serves both directions. We split the
  // adds because a whole 32-bit add behind the sign select did not meet the
  // clock at the slow corner.
  genvar stage;
  generate
    for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin : g_stage
      wire        neg = cordic_y_q[stage][31];
      // The first cycle adds the low half of each shifted operand only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] x_shift = cordic_x_q[stage] >>> stage;
      wire [31:0] y_shift = cordic_y_q[stage] >>> stage;
      wire [31:0] z_step = atan_step(stage);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [15:0] x_term = y_shift[15:0] ^ {16{neg}};
      wire [15:0] y_term = x_shift[15:0] ^ {16{!neg}};
      wire [15:0] z_term = z_step[15:0] ^ {16{neg}};

      // Low halves
      always @(posedge clk) begin
        cordic_x_lo_q[stage] <= {1'b0, cordic_x_q[stage][15:0]} + {1'b0, x_term} + {16'd0, neg};
        cordic_y_lo_q[stage] <= {1'b0, cordic_y_q[stage][15:0]} + {1'b0, y_term} + {16'd0, !neg};
        cordic_z_lo_q[stage] <= {1'b0, cordic_z_q[stage][15:0]} + {1'b0, z_term} + {16'd0, neg};
        cordic_x_hi_q[stage] <= cordic_x_q[stage][31:16];
        cordic_y_hi_q[stage] <= cordic_y_q[stage][31:16];
        cordic_z_hi_q[stage] <= cordic_z_q[stage][31:16];
        cordic_neg_q[stage]  <= neg;
      end

      // High halves; the shifted operands only need the high input bits
      wire        neg_hi = cordic_neg_q[stage];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] x_hi_shift = $signed({cordic_x_hi_q[stage], 16'd0}) >>> stage;
      wire [31:0] y_hi_shift = $signed({cordic_y_hi_q[stage], 16'd0}) >>> stage;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [15:0] x_hi_term = y_hi_shift[31:16] ^ {16{neg_hi}};
      wire [15:0] y_hi_term = x_hi_shift[31:16] ^ {16{!neg_hi}};
      wire [15:0] z_hi_term = z_step[31:16] ^ {16{neg_hi}};

      always @(posedge clk) begin
        cordic_x_q[stage+1] <= {
          cordic_x_hi_q[stage] + x_hi_term + {15'd0, cordic_x_lo_q[stage][16]},
          cordic_x_lo_q[stage][15:0]
        };
        cordic_y_q[stage+1] <= {
          cordic_y_hi_q[stage] + y_hi_term + {15'd0, cordic_y_lo_q[stage][16]},
          cordic_y_lo_q[stage][15:0]
        };
        cordic_z_q[stage+1] <= {
          cordic_z_hi_q[stage] + z_hi_term + {15'd0, cordic_z_lo_q[stage][16]},
          cordic_z_lo_q[stage][15:0]
        };
      end
    end
  endgenerate

  assign cordic_out_valid = cordic_valid_q[LATENCY-1];
  assign cordic_out_mag   = cordic_x_q[ITERATIONS];
  assign cordic_out_ang   = cordic_z_q[ITERATIONS];

endmodule
