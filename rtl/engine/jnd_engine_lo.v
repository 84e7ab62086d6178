// Local-oscillator table: C[k] = round(15*cos(2*pi*(k+0.5)/32)), S[k] the same with sin.
module jnd_engine_lo (
    input  wire [4:0] lo_index,
    output reg  [4:0] lo_cos,
    output reg  [4:0] lo_sin
);

  always @(*) begin
    case (lo_index)
      5'd0: begin
        lo_cos = 5'sd15;
        lo_sin = 5'sd1;
      end
      5'd1: begin
        lo_cos = 5'sd14;
        lo_sin = 5'sd4;
      end
      5'd2: begin
        lo_cos = 5'sd13;
        lo_sin = 5'sd7;
      end
      5'd3: begin
        lo_cos = 5'sd12;
        lo_sin = 5'sd10;
      end
      5'd4: begin
        lo_cos = 5'sd10;
        lo_sin = 5'sd12;
      end
      5'd5: begin
        lo_cos = 5'sd7;
        lo_sin = 5'sd13;
      end
      5'd6: begin
        lo_cos = 5'sd4;
        lo_sin = 5'sd14;
      end
      5'd7: begin
        lo_cos = 5'sd1;
        lo_sin = 5'sd15;
      end
      5'd8: begin
        lo_cos = -5'sd1;
        lo_sin = 5'sd15;
      end
      5'd9: begin
        lo_cos = -5'sd4;
        lo_sin = 5'sd14;
      end
      5'd10: begin
        lo_cos = -5'sd7;
        lo_sin = 5'sd13;
      end
      5'd11: begin
        lo_cos = -5'sd10;
        lo_sin = 5'sd12;
      end
      5'd12: begin
        lo_cos = -5'sd12;
        lo_sin = 5'sd10;
      end
      5'd13: begin
        lo_cos = -5'sd13;
        lo_sin = 5'sd7;
      end
      5'd14: begin
        lo_cos = -5'sd14;
        lo_sin = 5'sd4;
      end
      5'd15: begin
        lo_cos = -5'sd15;
        lo_sin = 5'sd1;
      end
      5'd16: begin
        lo_cos = -5'sd15;
        lo_sin = -5'sd1;
      end
      5'd17: begin
        lo_cos = -5'sd14;
        lo_sin = -5'sd4;
      end
      5'd18: begin
        lo_cos = -5'sd13;
        lo_sin = -5'sd7;
      end
      5'd19: begin
        lo_cos = -5'sd12;
        lo_sin = -5'sd10;
      end
      5'd20: begin
        lo_cos = -5'sd10;
        lo_sin = -5'sd12;
      end
      5'd21: begin
        lo_cos = -5'sd7;
        lo_sin = -5'sd13;
      end
      5'd22: begin
        lo_cos = -5'sd4;
        lo_sin = -5'sd14;
      end
      5'd23: begin
        lo_cos = -5'sd1;
        lo_sin = -5'sd15;
      end
      5'd24: begin
        lo_cos = 5'sd1;
        lo_sin = -5'sd15;
      end
      5'd25: begin
        lo_cos = 5'sd4;
        lo_sin = -5'sd14;
      end
      5'd26: begin
        lo_cos = 5'sd7;
        lo_sin = -5'sd13;
      end
      5'd27: begin
        lo_cos = 5'sd10;
        lo_sin = -5'sd12;
      end
      5'd28: begin
        lo_cos = 5'sd12;
        lo_sin = -5'sd10;
      end
      5'd29: begin
        lo_cos = 5'sd13;
        lo_sin = -5'sd7;
      end
      5'd30: begin
        lo_cos = 5'sd14;
        lo_sin = -5'sd4;
      end
      default: begin
        lo_cos = 5'sd15;
        lo_sin = -5'sd1;
      end
    endcase
  end

endmodule
