// Round-robin request picker, one grant per cycle
module jnd_code_rr #(
    parameter integer WIDTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] rr_req,
    input  wire             rr_taken,
    output wire [WIDTH-1:0] rr_grant
);

  reg  [WIDTH-1:0] rr_above;
  wire [WIDTH-1:0] rr_req_above;
  wire [WIDTH-1:0] rr_pick_above;
  wire [WIDTH-1:0] rr_pick_any;

  // Requests above the last grant win, then the lowest of all
  assign rr_req_above = rr_req & rr_above;
  assign rr_pick_above = rr_req_above & (~rr_req_above + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign rr_pick_any = rr_req & (~rr_req + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign rr_grant = (|rr_req_above) ? rr_pick_above : rr_pick_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_above <= {WIDTH{1'b1}};
    end else if (rr_taken && |rr_req) begin
      rr_above <= ~(rr_grant | (rr_grant -{{(WIDTH - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
