"""The acquisition window case from a random initial state of every flop and memory, cache and snapshot included."""

from top_acq_invalid import SAMPLES, build as invalid_build  # noqa: F401


def build(case):
    invalid_build(case)
    case.sim_options["two_state"] = 13
