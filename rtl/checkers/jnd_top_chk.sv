// Top-level invariants: the loop's issue bound keeps every mailbox from being
// overwritten and every update on time.
module jnd_top_chk #(
    parameter integer NUM_ENGINES = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [NUM_ENGINES-1:0] eng_mbox_overrun,
    input wire [NUM_ENGINES-1:0] eng_late
);

  no_mbox_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) eng_mbox_overrun == '0)
  else $error("a dump overwrote a mailbox that the loop had not read");

  no_late_update :
  assert property (@(posedge clk) disable iff (!rst_n) eng_late == '0)
  else $error("a loop update arrived after its apply sample");

endmodule
