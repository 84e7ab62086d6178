"""top_sec128_sync from a random initial state, so the sync history, loop state and shadows start with junk."""

from top_sec128_sync import SAMPLES, build as sync_build  # noqa: F401


def build(case):
    sync_build(case)
    case.sim_options["two_state"] = 31
