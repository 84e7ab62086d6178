# M045: the point sums reset to all ones. The property that makes the reset
# value unread is proved on the unchanged resampler by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . jnd_ram_sp.v jnd_acq_snap.v M045.sv --top M045
prep -top M045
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
rtl/include/jnd_defs.vh
rtl/lib/jnd_ram_sp.v
rtl/acq/jnd_acq_snap.v
M045.sv
