// Bind of the codeless monitor's checker, for the builds that have the monitor
bind jnd_codeless jnd_codeless_chk u_codeless_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tb_sample_count (tb_sample_count[31:0]),
    .unit_req_valid  (unit_req_valid),
    .unit_req_sel    (unit_req_sel),
    .mon_rsp_valid   (mon_rsp_valid),
    .mon_sym_valid   (mon_sym_valid),
    .mon_sym_data    (mon_sym_data),
    .mon_sym_ready   (mon_sym_ready),
    .mon_ev_alarm    (mon_ev_alarm),
    .mon_tap_snapshot(mon_tap_snapshot),
    .mon_tap_pick    (mon_tap_pick),
    .mon_running     (mon_running),
    .mon_break_event (mon_break_event),
    .bank_dump_done  (bank_dump_done),
    .loop_busy       (loop_busy),
    .loop_done       (loop_done),
    .rec_busy        (rec_busy),
    .mon_upd_valid   (mon_upd_valid),
    .mon_upd_apply   (mon_upd_apply)
);
