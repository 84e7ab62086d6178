// Bind of the jnd_cond checker for its unit bench

bind jnd_cond jnd_cond_chk u_cond_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tb_tick          (tb_tick),
    .tb_phase         (tb_phase),
    .fe_strobe        (fe_strobe),
    .cond_i           (cond_i),
    .cond_q           (cond_q),
    .cond_blank       (cond_blank),
    .cond_strobe_phase(cond_strobe_phase),
    .cond_strobe_seen (cond_strobe_seen),
    .cond_miss_count  (cond_miss_count),
    .cond_double_count(cond_double_count),
    .cond_ev_phase    (cond_ev_phase),
    .cond_ev_miss     (cond_ev_miss),
    .cond_ev_double   (cond_ev_double)
);
