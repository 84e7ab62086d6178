// Bind of the jnd_meas checker for its unit bench

bind jnd_meas jnd_meas_chk u_meas_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tb_epoch_tick    (tb_epoch_tick),
    .cond_strobe_phase(cond_strobe_phase),
    .cap_rd_valid     (cap_rd_valid),
    .cap_rd_ch        (cap_rd_ch),
    .meas_valid       (meas_valid),
    .meas_data        (meas_data),
    .meas_last        (meas_last),
    .meas_ready       (meas_ready),
    .meas_drop        (meas_drop)
);
