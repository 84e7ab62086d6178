# Fetch logic of one code generator (16 streams), with every input free: a
# running slot's next-word request is granted at the latest as the 17th grant
# of the generator's memory-code port after it is raised. Unbounded proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . jnd_code_rr.v jnd_code_fetch.v code_fetch_next.sv --top code_fetch_next
prep -top code_fetch_next
async2sync

[files]
../../rtl/include/jnd_defs.vh
../../rtl/code/jnd_code_rr.v
../../rtl/code/jnd_code_fetch.v
code_fetch_next.sv
