# One engine, code generator and mailbox RAM macros cut out: every slot takes
# each sample exactly once, an active slot accumulates it, commits, restarts and
# stage changes apply only on the sample of a posted pilot dump, and no active
# slot selects an absent input. Unbounded proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . fakeram_256x64.v jnd_ram_sp.v jnd_ram_1r1w.v jnd_engine_lo.v jnd_engine_cmd.v jnd_engine_intake.v jnd_engine_slots.v jnd_engine_ctl.v jnd_engine_context.v jnd_engine_carry.v jnd_engine_nco.v jnd_engine_wipe.v jnd_engine_count.v jnd_engine_acc.v jnd_engine_dump.v jnd_engine_pipe.v jnd_engine_mbox.v jnd_corr_engine.v engine_context.sv --top engine_context
prep -top engine_context
flatten
memory -nomap
memory_map
opt_clean
async2sync
setundef -undriven -anyseq
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/jnd_defs.vh
../../rtl/lib/sim/fakeram_256x64.v
../../rtl/lib/jnd_ram_sp.v
../../rtl/lib/jnd_ram_1r1w.v
../../rtl/engine/jnd_engine_lo.v
../../rtl/engine/jnd_engine_cmd.v
../../rtl/engine/jnd_engine_intake.v
../../rtl/engine/jnd_engine_slots.v
../../rtl/engine/jnd_engine_ctl.v
../../rtl/engine/jnd_engine_context.v
../../rtl/engine/jnd_engine_carry.v
../../rtl/engine/jnd_engine_nco.v
../../rtl/engine/jnd_engine_wipe.v
../../rtl/engine/jnd_engine_count.v
../../rtl/engine/jnd_engine_acc.v
../../rtl/engine/jnd_engine_dump.v
../../rtl/engine/jnd_engine_pipe.v
../../rtl/engine/jnd_engine_mbox.v
../../rtl/engine/jnd_corr_engine.v
engine_context.sv
