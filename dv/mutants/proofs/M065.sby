# M065: the rate copy taken in every cycle but the start. The register window,
# the control and both resamplers on the same controls. k-induction, k = 4.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . jnd_ram_sp.v jnd_ram_1r1w.v jnd_acq_regs.v jnd_acq_ctl.v jnd_acq_snap.v jnd_acq_snap_mutant.v M065.sv --top M065
prep -top M065
flatten
async2sync
setundef -undriven -anyseq

[files]
rtl/include/jnd_defs.vh
rtl/include/jnd_regs.vh
rtl/lib/jnd_ram_sp.v
rtl/lib/jnd_ram_1r1w.v
rtl/acq/jnd_acq_regs.v
rtl/acq/jnd_acq_ctl.v
rtl/acq/jnd_acq_snap.v
jnd_acq_snap_mutant.v
M065.sv
