// Synthesizable RTL of the block, shared by every build
+incdir+include
-F jnd_lib.f
front/jnd_timebase.v
front/jnd_cond.v
code/jnd_code_rr.v
code/jnd_code_fetch.v
code/jnd_code_gen.v
code/jnd_code_ram_bank.v
code/jnd_code_ram.v
engine/jnd_engine_lo.v
engine/jnd_engine_ctl.v
engine/jnd_engine_pipe.v
engine/jnd_engine_mbox.v
engine/jnd_corr_engine.v
loop/jnd_cordic.v
loop/jnd_divider.v
loop/jnd_loop_sched.v
loop/jnd_loop_lock.v
loop/jnd_loop_filter.v
loop/jnd_loop_dp.v
loop/jnd_sync_engine.v
loop/jnd_loop.v
meas/jnd_meas.v
host/jnd_host_counter.v
host/jnd_host_events.v
host/jnd_host_axil.v
host/jnd_host.v
host/jnd_dma_queue.v
host/jnd_dma.v
-F jnd_acq.f
top/jnd_top.v
