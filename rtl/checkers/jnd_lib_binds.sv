// Binds of the library wrapper checkers

bind jnd_ram_sp jnd_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk     (clk),
    .ram_en  (ram_en),
    .ram_we  (ram_we),
    .ram_addr(ram_addr)
);

bind jnd_ram_1r1w jnd_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk        (clk),
    .ram_rd_en  (ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_wr_en  (ram_wr_en),
    .ram_wr_addr(ram_wr_addr)
);
