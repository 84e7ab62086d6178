"""top_e5b_track from a random initial state, so unreset RAMs (loop state, shadows, code RAMs) start with junk (DR-2)."""

from top_e5b_track import SAMPLES, build as track_build  # noqa: F401


def build(case):
    track_build(case)
    case.sim_options["two_state"] = 23
