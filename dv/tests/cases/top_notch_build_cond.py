"""The build without notches tracks two satellites behind DC removal and frequency translation, as top_cond_track."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from top_cond_track import SAMPLES, build as build_tracking  # noqa: E402, F401
from top_notch_build_e5b import check_build  # noqa: E402


def build(case):
    case.sim_options["build"] = "no_notch"
    build_tracking(case)
    check_build(case)
