// Checkers of the adaptive notch, for simulation and lint of the builds that have it
checkers/jnd_notch_chk.sv
checkers/jnd_notch_binds.sv
