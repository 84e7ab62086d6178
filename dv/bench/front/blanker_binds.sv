// Bind of the jnd_blanker checker for its unit bench

bind jnd_blanker jnd_blanker_chk u_blanker_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tb_tick        (tb_tick),
    .step_q         (step_q),
    .cond_i         (cond_i),
    .cond_q         (cond_q),
    .cond_blank     (cond_blank),
    .blank_out_i    (blank_out_i),
    .blank_out_q    (blank_out_q),
    .blank_out_flag (blank_out_flag),
    .out_own_q      (out_own_q),
    .own_line_q     (own_line_q),
    .filled_q       (filled_q),
    .count_q        (count_q),
    .run_q          (run_q),
    .floor_q        (floor_q),
    .blank_ev_sat   (blank_ev_sat),
    .blank_rsp_valid(blank_rsp_valid),
    .blank_rsp_err  (blank_rsp_err),
    .blank_rsp_rdata(blank_rsp_rdata),
    .answer_write_q (answer_write_q),
    .answer_word_q  (answer_word_q),
    .commit_valid_q (commit_valid_q),
    .commit_word_q  (commit_word_q)
);
