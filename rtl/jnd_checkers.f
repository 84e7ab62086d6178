// Bound checkers, for simulation and lint only
checkers/jnd_ram_sp_chk.sv
checkers/jnd_ram_1r1w_chk.sv
checkers/jnd_lib_binds.sv
