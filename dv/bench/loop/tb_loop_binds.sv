// Checker bind for the loop bench
bind jnd_loop jnd_loop_chk #(
    .DR_WIDTH(DR_WIDTH)
) u_loop_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mbox_full     (mbox_full),
    .mbox_rd_valid (mbox_rd_valid),
    .mbox_rd_ch    (mbox_rd_ch),
    .mbox_rd_data  (mbox_rd_data),
    .upd_valid     (upd_valid),
    .upd_ch        (upd_data[5:0]),
    .sym_valid     (sym_valid),
    .loop_lock_loss(loop_lock_loss),
    .ram_en        (ram_en),
    .ram_we        (ram_we),
    .sched_issue   (sched_issue),
    .dp_wr_valid   (dp_wr_valid),
    .sched_phase   (sched_phase),
    .dbg_rd_valid  (dbg_rd_valid),
    .dbg_rd_done   (dbg_rd_done)
);
