// Binds of the FFT checker for the FFT bench

bind jnd_acq_fft_dif jnd_acq_fft_chk #(
    .LOG2N_MAX  (LOG2N_MAX),
    .BIT_REVERSE(1)
) u_fft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fft_log2n    (fft_log2n),
    .fft_in_valid (fft_in_valid),
    .fft_flush    (fft_flush),
    .fft_out_valid(fft_out_valid),
    .fft_out_index(fft_out_index),
    .fft_out_first(fft_out_first),
    .fft_out_last (fft_out_last),
    .fft_busy     (fft_busy)
);

bind jnd_acq_fft_dit jnd_acq_fft_chk #(
    .LOG2N_MAX  (LOG2N_MAX),
    .BIT_REVERSE(0)
) u_fft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fft_log2n    (fft_log2n),
    .fft_in_valid (fft_in_valid),
    .fft_flush    (fft_flush),
    .fft_out_valid(fft_out_valid),
    .fft_out_index(fft_out_index),
    .fft_out_first(fft_out_first),
    .fft_out_last (fft_out_last),
    .fft_busy     (fft_busy)
);
