// Reset synchronizer: asserts at once, releases on the second clock edge
module jnd_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rst_meta_q;
  // The released reset clears the block asynchronously and is also sampled by
  // the checkers' disable iff, which Verilator counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  reg rst_out_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_n_out = rst_out_q;

endmodule
