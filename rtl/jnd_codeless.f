// Codeless monitor, in every build that has it
codeless/jnd_codeless_regs.v
codeless/jnd_codeless_phase.v
codeless/jnd_codeless_front.v
codeless/jnd_codeless_lane.v
codeless/jnd_codeless_bank.v
codeless/jnd_codeless_cordic.v
codeless/jnd_codeless_loop.v
codeless/jnd_codeless_rec.v
codeless/jnd_codeless.v
