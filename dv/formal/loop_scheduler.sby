# Loop scheduler at four channels: each dump issued exactly once within 8*4+16
# cycles, eight cycles apart. Unbounded proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang jnd_loop_sched.v loop_scheduler.sv --top loop_scheduler
prep -top loop_scheduler
async2sync

[files]
../../rtl/loop/jnd_loop_sched.v
loop_scheduler.sv
