# Memory-code RAM bank at four requesters, depth 4 and the response register:
# round-robin grant within the requester count, one grant a cycle, and every
# read answered three cycles after its grant with its tag and the last word
# written. Unbounded proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang jnd_code_rr.v jnd_ram_sp.v jnd_code_ram_bank.v code_ram_grant.sv --top code_ram_grant
prep -top code_ram_grant
async2sync

[files]
../../rtl/code/jnd_code_rr.v
../../rtl/lib/jnd_ram_sp.v
../../rtl/code/jnd_code_ram_bank.v
code_ram_grant.sv
