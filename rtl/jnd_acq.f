// Acquisition engine: FFT pipelines, their twiddle ROM and the engine around them
acq/jnd_acq_twiddle.v
acq/jnd_acq_fft_delay.v
acq/jnd_acq_fft_bf.v
acq/jnd_acq_fft_tw.v
acq/jnd_acq_fft_frame.v
acq/jnd_acq_fft_dif.v
acq/jnd_acq_fft_dit.v
acq/jnd_acq_regs.v
acq/jnd_acq_snap.v
acq/jnd_acq_code.v
acq/jnd_acq_feed.v
acq/jnd_acq_cache.v
acq/jnd_acq_prod.v
acq/jnd_acq_accum.v
acq/jnd_acq_muladd.v
acq/jnd_acq_handoff.v
acq/jnd_acq_record.v
acq/jnd_acq_ctl.v
acq/jnd_acq.v
