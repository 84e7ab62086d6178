// Vectoring CORDIC, 16 iterations, one vector per cycle.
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

  reg         [ITERATIONS:0] cordic_valid_q;
  reg signed  [        31:0] cordic_x_q                 [0:ITERATIONS];
  reg signed  [        31:0] cordic_y_q                 [0:ITERATIONS];
  reg         [        31:0] cordic_z_q                 [0:ITERATIONS];

  wire signed [        31:0] cordic_in_xs = cordic_in_x;
  wire signed [        31:0] cordic_in_ys = cordic_in_y;

  // Valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {(ITERATIONS + 1) {1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[ITERATIONS-1:0], cordic_in_valid};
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
  genvar stage;
  generate
    for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin : g_stage
      wire signed [31:0] x_shift = cordic_x_q[stage] >>> stage;
      wire signed [31:0] y_shift = cordic_y_q[stage] >>> stage;

      always @(posedge clk) begin
        if (!cordic_y_q[stage][31]) begin
          cordic_x_q[stage+1] <= cordic_x_q[stage] + y_shift;
          cordic_y_q[stage+1] <= cordic_y_q[stage] - x_shift;
          cordic_z_q[stage+1] <= cordic_z_q[stage] + atan_step(stage);
        end else begin
          cordic_x_q[stage+1] <= cordic_x_q[stage] - y_shift;
          cordic_y_q[stage+1] <= cordic_y_q[stage] + x_shift;
          cordic_z_q[stage+1] <= cordic_z_q[stage] - atan_step(stage);
        end
      end
    end
  endgenerate

  assign cordic_out_valid = cordic_valid_q[ITERATIONS];
  assign cordic_out_mag   = cordic_x_q[ITERATIONS];
  assign cordic_out_ang   = cordic_z_q[ITERATIONS];

endmodule
