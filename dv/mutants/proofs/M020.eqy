# M020: a different default for the stage-5 sum. Only combinational logic
# changes, so registers matched by name make the check complete.

[gold]
read_slang -I rtl/include rtl/engine/jnd_engine_acc.v --top jnd_engine_acc
prep -top jnd_engine_acc
memory_map
opt_clean

[gate]
read_slang -I rtl/include jnd_engine_acc_mutant.v --top jnd_engine_acc_mutant
rename jnd_engine_acc_mutant jnd_engine_acc
prep -top jnd_engine_acc
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 1
