# The resampler with its RAM macros cut out: the point sums are read only
# after a start, which clears them. Unbounded proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . jnd_ram_sp.v jnd_acq_snap.v acq_snap_sums.sv --top acq_snap_sums
prep -top acq_snap_sums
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
../../rtl/lib/jnd_ram_sp.v
../../rtl/acq/jnd_acq_snap.v
acq_snap_sums.sv
