"""Missing and double strobes on an input that two channels track: blanked zeros and replaced samples, against the model."""

from top_e5b_track import SAMPLES, build as track_build  # noqa: F401


def build(case):
    track_build(case)
    case.params.update(axi_latency=80, axi_aw_stall=25, axi_w_stall=25, axi_b_stall=25)
    for period in range(1000, 6000, 97):
        case.missing(0, period)
    for period in range(1030, 6000, 131):
        case.double(0, period, -8, 7)
    for period in range(1500, 1520):
        case.missing(1, period)
