# M067: the padding of the monitor's blank flags for selects 6 and 7, in the
# six- and four-input builds. Only combinational logic changes, so registers
# matched by name make the check complete. The padded flags and the refusal
# term are left unmatched, so that the flag's register is checked on its
# whole input, where the refusal term covers selects 6 and 7.

[gold]
read_slang -I rtl/include rtl/engine/jnd_engine_lo.v rtl/codeless/jnd_codeless_phase.v rtl/codeless/jnd_codeless_front.v M067.sv --top M067
prep -top M067
flatten
memory_map
opt_clean

[gate]
read_slang -I rtl/include -D FRONT=jnd_codeless_front_mutant rtl/engine/jnd_engine_lo.v rtl/codeless/jnd_codeless_phase.v jnd_codeless_front_mutant.v M067.sv --top M067
prep -top M067
flatten
memory_map
opt_clean

[match *]
gold-nomatch *mon_cap_blank
gate-nomatch *mon_cap_blank
gold-nomatch *mon_input_present
gate-nomatch *mon_input_present

[collect *]
join *

[strategy sat]
use sat
depth 1
