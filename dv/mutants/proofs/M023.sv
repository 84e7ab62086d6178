// Registers of both copies cut and matched by name, so each cycle compares the
// outputs and next register values of the two from one shared state
module M023 (
    input logic clk,
    input logic rst_in_n
);

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Every other input of the miter, present register values included, is free
  logic trigger;
  miter u_miter (
      .in_clk  (clk),
      .in_rst_n(started && rst_in_n),
      .trigger (trigger)
  );

  // Both copies start from one state, as storage without a reset does here
  always_comb begin
    if (!started) assume (!trigger);
    if (started) assert (!trigger);
  end

endmodule
