// Checker of the codeless monitor, with the builds that list jnd_codeless.f
checkers/jnd_codeless_chk.sv
checkers/jnd_codeless_binds.sv
