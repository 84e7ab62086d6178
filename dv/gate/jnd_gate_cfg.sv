// Binds the shell's jnd_top to the synthesized netlist of the same name
config jnd_gate_cfg;
  design work.tb_top;
  default liblist work netlist;
  instance tb_top.dut.u_netlist liblist netlist;
endconfig
