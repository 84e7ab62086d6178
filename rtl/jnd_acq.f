// Acquisition engine: FFT pipelines and their twiddle ROM
acq/jnd_acq_twiddle.v
acq/jnd_acq_fft_delay.v
acq/jnd_acq_fft_bf.v
acq/jnd_acq_fft_tw.v
acq/jnd_acq_fft_frame.v
acq/jnd_acq_fft_dif.v
acq/jnd_acq_fft_dit.v
