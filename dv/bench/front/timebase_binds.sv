// Bind of the jnd_timebase checker for its unit bench

bind jnd_timebase jnd_timebase_chk u_timebase_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tb_tick        (tb_tick),
    .tb_phase       (tb_phase),
    .tb_sample_count(tb_sample_count),
    .tb_cycle_count (tb_cycle_count),
    .tb_epoch       (tb_epoch),
    .tb_epoch_tick  (tb_epoch_tick),
    .time_mark      (time_mark),
    .tb_tmark_cycle (tb_tmark_cycle),
    .tb_tmark_count (tb_tmark_count),
    .tb_tmark_event (tb_tmark_event),
    .pps            (pps),
    .host_pps_enable(host_pps_enable)
);
