// Sequential vectoring CORDIC of the codeless monitor, with the iteration of
// the loop processor's CORDIC (16 micro-rotations, the same angle table). One
// micro-rotation takes three cycles: the shifts, the low 16 bits of the adds
// and the high 16 bits, so a vector takes 49 cycles from start to done.
// Inputs must lie within plus or minus 2^29.
module jnd_codeless_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        cordic_start,
    input  wire [31:0] cordic_x,
    input  wire [31:0] cordic_y,
    output reg         cordic_done,
    output wire [31:0] cordic_mag,
    output wire [31:0] cordic_ang
);

  localparam [3:0] LAST_ITERATION = 4'd15;
  localparam [1:0] PHASE_SHIFT = 2'd0;
  localparam [1:0] PHASE_LOW = 2'd1;
  localparam [1:0] PHASE_HIGH = 2'd2;

  // Arctangent table, a full cycle is 2^32
  function [31:0] atan_step;
    input [3:0] index;
    begin
      case (index)
        4'd0: atan_step = 32'd536870912;
        4'd1: atan_step = 32'd316933406;
        4'd2: atan_step = 32'd167458907;
        4'd3: atan_step = 32'd85004756;
        4'd4: atan_step = 32'd42667331;
        4'd5: atan_step = 32'd21354465;
        4'd6: atan_step = 32'd10679838;
        4'd7: atan_step = 32'd5340245;
        4'd8: atan_step = 32'd2670163;
        4'd9: atan_step = 32'd1335087;
        4'd10: atan_step = 32'd667544;
        4'd11: atan_step = 32'd333772;
        4'd12: atan_step = 32'd166886;
        4'd13: atan_step = 32'd83443;
        4'd14: atan_step = 32'd41722;
        default: atan_step = 32'd20861;
      endcase
    end
  endfunction

  reg                cordic_run;
  reg         [ 1:0] cordic_phase;
  reg         [ 3:0] cordic_index;
  reg signed  [31:0] cordic_xr;
  reg signed  [31:0] cordic_yr;
  reg         [31:0] cordic_zr;
  reg signed  [31:0] cordic_xs;
  reg signed  [31:0] cordic_ys;

  wire signed [31:0] cordic_in_x = cordic_x;
  wire signed [31:0] cordic_in_y = cordic_y;
  wire               cordic_last = (cordic_phase == PHASE_HIGH) && (cordic_index == LAST_ITERATION);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_run   <= 1'b0;
      cordic_phase <= PHASE_SHIFT;
      cordic_index <= 4'd0;
      cordic_done  <= 1'b0;
    end else begin
      cordic_done <= cordic_run && cordic_last;
      if (cordic_start) begin
        cordic_run   <= 1'b1;
        cordic_phase <= PHASE_SHIFT;
        cordic_index <= 4'd0;
      end else if (cordic_run) begin
        cordic_phase <= (cordic_phase == PHASE_HIGH) ? PHASE_SHIFT : cordic_phase + 1'b1;
        if (cordic_phase == PHASE_HIGH) begin
          cordic_index <= cordic_index + 1'b1;
        end
        if (cordic_last) begin
          cordic_run <= 1'b0;
        end
      end
    end
  end

  // Half-plane rotation on start, then the three phases. The shift phase also
  // takes the direction, and the adds negate by inversion and a carry in, so
  // no select follows an adder.
  reg         cordic_down;
  reg  [31:0] cordic_angle;
  reg  [16:0] cordic_x_lo;
  reg  [16:0] cordic_y_lo;
  reg  [16:0] cordic_z_lo;

  wire [31:0] cordic_xs_dir = cordic_xs ^ {32{!cordic_down}};
  wire [31:0] cordic_ys_dir = cordic_ys ^ {32{cordic_down}};
  wire [31:0] cordic_angle_dir = cordic_angle ^ {32{cordic_down}};

  always @(posedge clk) begin
    if (cordic_start) begin
      if (cordic_in_x < 0) begin
        cordic_xr <= -cordic_in_x;
        cordic_yr <= -cordic_in_y;
        cordic_zr <= 32'h8000_0000;
      end else begin
        cordic_xr <= cordic_in_x;
        cordic_yr <= cordic_in_y;
        cordic_zr <= 32'd0;
      end
    end else if (cordic_run) begin
      case (cordic_phase)
        PHASE_SHIFT: begin
          cordic_xs    <= cordic_xr >>> cordic_index;
          cordic_ys    <= cordic_yr >>> cordic_index;
          cordic_down  <= cordic_yr[31];
          cordic_angle <= atan_step(cordic_index);
        end
        PHASE_LOW: begin
          cordic_x_lo <= {1'b0, cordic_xr[15:0]} + {1'b0, cordic_ys_dir[15:0]} + {16'd0, cordic_down};
          cordic_y_lo <= {1'b0, cordic_yr[15:0]} + {1'b0, cordic_xs_dir[15:0]} + {16'd0, !cordic_down};
          cordic_z_lo <= {1'b0, cordic_zr[15:0]} + {1'b0, cordic_angle_dir[15:0]} + {16'd0, cordic_down};
        end
        default: begin
          cordic_xr <= {
            cordic_xr[31:16] + cordic_ys_dir[31:16] + {15'd0, cordic_x_lo[16]}, cordic_x_lo[15:0]
          };
          cordic_yr <= {
            cordic_yr[31:16] + cordic_xs_dir[31:16] + {15'd0, cordic_y_lo[16]}, cordic_y_lo[15:0]
          };
          cordic_zr <= {
            cordic_zr[31:16] + cordic_angle_dir[31:16] + {15'd0, cordic_z_lo[16]}, cordic_z_lo[15:0]
          };
        end
      endcase
    end
  end

  assign cordic_mag = cordic_xr;
  assign cordic_ang = cordic_zr;

endmodule
