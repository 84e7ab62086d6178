# M005: a wider zero fill in the histogram read word. Only combinational logic
# changes, so registers matched by name make the check complete.

[gold]
read_slang -I rtl/include rtl/front/jnd_cond.v --top jnd_cond
prep -top jnd_cond
memory_map
opt_clean

[gate]
read_slang -I rtl/include jnd_cond_mutant.v --top jnd_cond_mutant
rename jnd_cond_mutant jnd_cond
prep -top jnd_cond
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 1
