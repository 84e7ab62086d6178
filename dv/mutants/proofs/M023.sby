# M023: the CORDIC valid never set. Only combinational logic changes, so the
# registers of both copies are cut and matched by name, and one step of
# induction (k = 1) compares the two from every shared state.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I . jnd_cordic.v jnd_divider.v jnd_loop_disc.v jnd_loop_disc_mutant.v --top jnd_loop_disc --top jnd_loop_disc_mutant
proc
opt_clean
memory -nomap
memory_map
opt_clean
expose -dff -cut
async2sync
miter -equiv -flatten jnd_loop_disc jnd_loop_disc_mutant miter
read_verilog -formal -sv M023.sv
hierarchy -top M023
proc
flatten
setundef -undriven -anyseq
opt -full

[files]
rtl/include/jnd_defs.vh
rtl/include/jnd_regs.vh
rtl/loop/jnd_cordic.v
rtl/loop/jnd_divider.v
rtl/loop/jnd_loop_disc.v
jnd_loop_disc_mutant.v
M023.sv
