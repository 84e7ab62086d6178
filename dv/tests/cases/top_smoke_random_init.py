"""The register smoke test from a random initial state of every flop and memory in the block."""

from top_reg_smoke import SAMPLES, build as smoke_build  # noqa: F401


def build(case):
    smoke_build(case)
    case.sim_options["two_state"] = 11
