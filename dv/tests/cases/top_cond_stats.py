"""AGC sums and histograms over a window, from inputs that repeat every 16 samples so any window gives the same counts."""

import numpy as np

SAMPLES = 1700
PATTERNS = [
    ([-8, -7, -3, 0, 1, 2, 7, 7, 3, -1, -2, 0, 5, -5, 6, -6], [0, 0, 1, -1, 2, -2, 3, -3, 4, -4, 5, -5, 6, -6, 7, -8]),
    ([1] * 16, [-1] * 16),
    ([7, -8] * 8, [0] * 16),
    (list(range(-8, 8)), list(range(7, -9, -1))),
]


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    for k, (pattern_i, pattern_q) in enumerate(PATTERNS):
        case.fe[k]["i"] = np.resize(np.array(pattern_i), case.fe_periods)
        case.fe[k]["q"] = np.resize(np.array(pattern_q), case.fe_periods)
    for k in range(4):
        case.w(case.cond_reg(k, reg.COND_CTRL), 8 << reg.COND_AGC_WINDOW_LSB)
    case.wait(1200)
    for k, (pattern_i, pattern_q) in enumerate(PATTERNS):
        windows = 256 // 16
        case.r(case.cond_reg(k, reg.COND_AGC_SUM_I), windows * sum(abs(v) for v in pattern_i))
        case.r(case.cond_reg(k, reg.COND_AGC_SUM_Q), windows * sum(abs(v) for v in pattern_q))
        for rail, pattern in ((0, pattern_i), (1, pattern_q)):
            for value in range(-8, 8):
                case.w(case.cond_reg(k, reg.COND_HIST_ADDR), 16 * rail + value + 8)
                case.r(case.cond_reg(k, reg.COND_HIST_DATA), windows * pattern.count(value))
        case.rv(case.cond_reg(k, reg.COND_AGC_SEQ))
    case.check("host_log")
    case.check("agc_seq", minimum=3)
