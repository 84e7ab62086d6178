// Checker bound into every jnd_ram_1r1w
module jnd_ram_1r1w_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     ram_rd_en,
    input logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    input logic                     ram_wr_en,
    input logic [$clog2(DEPTH)-1:0] ram_wr_addr
);

  // The enables may be unknown only until their drivers have left power-up
  a_rd_en_known :
  assert property (@(posedge clk) !$isunknown($past(ram_rd_en)) |-> !$isunknown(ram_rd_en))
  else $error("jnd_ram_1r1w %m: ram_rd_en went unknown after it was driven");

  a_wr_en_known :
  assert property (@(posedge clk) !$isunknown($past(ram_wr_en)) |-> !$isunknown(ram_wr_en))
  else $error("jnd_ram_1r1w %m: ram_wr_en went unknown after it was driven");

  a_rd_addr_known :
  assert property (@(posedge clk) ram_rd_en === 1'b1 |-> !$isunknown(ram_rd_addr))
  else $error("jnd_ram_1r1w %m: ram_rd_addr unknown while reading");

  a_wr_addr_known :
  assert property (@(posedge clk) ram_wr_en === 1'b1 |-> !$isunknown(ram_wr_addr))
  else $error("jnd_ram_1r1w %m: ram_wr_addr unknown while writing");

  a_rd_addr_in_range :
  assert property (@(posedge clk) ram_rd_en === 1'b1 |-> int'(ram_rd_addr) < DEPTH)
  else $error("jnd_ram_1r1w %m: read address %0d past depth %0d", ram_rd_addr, DEPTH);

  a_wr_addr_in_range :
  assert property (@(posedge clk) ram_wr_en === 1'b1 |-> int'(ram_wr_addr) < DEPTH)
  else $error("jnd_ram_1r1w %m: write address %0d past depth %0d", ram_wr_addr, DEPTH);

endmodule
