// Bind of the notch section checker, in the builds that have notches. It is
// kept out of jnd_binds.sv because a bind to a module that the build leaves
// out does not elaborate.

bind jnd_notch_section jnd_notch_chk u_notch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .notch_step    (notch_step),
    .sec_in_i      (sec_in_i),
    .sec_in_q      (sec_in_q),
    .sec_in_flag   (sec_in_flag),
    .sec_enable    (sec_enable),
    .sec_radius    (sec_radius),
    .sec_out_i     (sec_out_i),
    .sec_out_q     (sec_out_q),
    .sec_out_flag  (sec_out_flag),
    .drive_i       (drive_i),
    .drive_q       (drive_q),
    .grad_a_q      (grad_a_q),
    .grad_b_q      (grad_b_q),
    .sec_step      (sec_step),
    .sec_freq_load (sec_freq_load),
    .sec_freq_value(sec_freq_value),
    .sec_freq      (sec_freq)
);
