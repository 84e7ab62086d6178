// Checker bound into every jnd_ram_sp
module jnd_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     ram_en,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_addr
);

  // The enable may be unknown only until its driver has left power-up
  a_en_known :
  assert property (@(posedge clk) !$isunknown($past(ram_en)) |-> !$isunknown(ram_en))
  else $error("jnd_ram_sp %m: ram_en went unknown after it was driven");

  a_request_known :
  assert property (@(posedge clk) ram_en === 1'b1 |-> !$isunknown({ram_we, ram_addr}))
  else $error("jnd_ram_sp %m: ram_we or ram_addr unknown while enabled");

  a_addr_in_range :
  assert property (@(posedge clk) ram_en === 1'b1 |-> int'(ram_addr) < DEPTH)
  else $error("jnd_ram_sp %m: address %0d past depth %0d", ram_addr, DEPTH);

endmodule
