// Round-robin request picker, one grant per cycle. Urgent requests, when there
// are any, are picked ahead of the others, with the same rotation.
module jnd_code_rr #(
    parameter integer WIDTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] rr_req,
    input  wire [WIDTH-1:0] rr_urgent,
    input  wire             rr_taken,
    output wire [WIDTH-1:0] rr_grant
);

  // Bit i is set when any bit below i is set. The prefix is built in log2
  // steps, because a carry chain from the synthesis of x & -x missed the clock.
  function [WIDTH-1:0] any_below;
    input [WIDTH-1:0] value;
    integer shift;
    begin
      any_below = value << 1;
      for (shift = 1; shift < WIDTH; shift = shift * 2) begin
        any_below = any_below | (any_below << shift);
      end
    end
  endfunction

  function [WIDTH-1:0] lowest;
    input [WIDTH-1:0] value;
    begin
      lowest = value & ~any_below(value);
    end
  endfunction

  // The mask above the last grant is formed from the registered grant. No
  // grant yet leaves it empty, which picks the lowest request.
  reg [WIDTH-1:0] rr_last;
  wire [WIDTH-1:0] rr_above = any_below(rr_last);

  // Requests above the last grant win, then the lowest of all
  wire [WIDTH-1:0] rr_urgent_above = rr_urgent & rr_above;
  wire [WIDTH-1:0] rr_req_above = rr_req & rr_above;
  wire [WIDTH-1:0] rr_pick_urgent = (|rr_urgent_above) ? lowest(
      rr_urgent_above
  ) : lowest(
      rr_urgent
  );
  wire [WIDTH-1:0] rr_pick_req = (|rr_req_above) ? lowest(rr_req_above) : lowest(rr_req);

  assign rr_grant = (|rr_urgent) ? rr_pick_urgent : rr_pick_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last <= {WIDTH{1'b0}};
    end else if (rr_taken && |(rr_req | rr_urgent)) begin
      rr_last <= rr_grant;
    end
  end

endmodule
