// Synthesizable RTL of the block, shared by every build
+incdir+include
-F jnd_lib.f
front/jnd_timebase.v
front/jnd_cond.v
front/jnd_blanker.v
front/jnd_front.v
code/jnd_code_rr.v
code/jnd_code_fetch.v
code/jnd_code_defs.v
code/jnd_code_step.v
code/jnd_code_words.v
code/jnd_code_gen.v
code/jnd_code_ram_bank.v
code/jnd_code_ram.v
engine/jnd_engine_lo.v
engine/jnd_engine_cmd.v
engine/jnd_engine_intake.v
engine/jnd_engine_slots.v
engine/jnd_engine_ctl.v
engine/jnd_engine_context.v
engine/jnd_engine_carry.v
engine/jnd_engine_nco.v
engine/jnd_engine_wipe.v
engine/jnd_engine_count.v
engine/jnd_engine_acc.v
engine/jnd_engine_dump.v
engine/jnd_engine_pipe.v
engine/jnd_engine_mbox.v
engine/jnd_corr_engine.v
loop/jnd_cordic.v
loop/jnd_divider.v
loop/jnd_loop_sched.v
loop/jnd_loop_lock.v
loop/jnd_loop_filter.v
loop/jnd_loop_disc.v
loop/jnd_loop_ladder.v
loop/jnd_loop_wb.v
loop/jnd_loop_dp.v
loop/jnd_sync_engine.v
loop/jnd_loop.v
meas/jnd_meas.v
host/jnd_host_counter.v
host/jnd_host_events.v
host/jnd_host_axil.v
host/jnd_host_regs.v
host/jnd_host_seq.v
host/jnd_host_ctx.v
host/jnd_host.v
host/jnd_dma_queue.v
host/jnd_dma.v
-F jnd_acq.f
top/jnd_top.v
