// Bound checkers, for simulation and lint only
checkers/jnd_ram_sp_chk.sv
checkers/jnd_ram_1r1w_chk.sv
checkers/jnd_timebase_chk.sv
checkers/jnd_cond_chk.sv
checkers/jnd_blanker_chk.sv
checkers/jnd_front_chk.sv
checkers/jnd_meas_chk.sv
checkers/jnd_code_gen_chk.sv
checkers/jnd_code_ram_chk.sv
checkers/jnd_corr_engine_chk.sv
checkers/jnd_loop_chk.sv
checkers/jnd_axil_chk.sv
checkers/jnd_host_chk.sv
checkers/jnd_axi_wr_chk.sv
checkers/jnd_dma_chk.sv
checkers/jnd_top_chk.sv
checkers/jnd_acq_fft_chk.sv
checkers/jnd_acq_chk.sv
checkers/jnd_lib_binds.sv
checkers/jnd_binds.sv
