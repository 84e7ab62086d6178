"""L5-style symbols from warm starts in the locked stage: 20-epoch pilot and 10-epoch data integration."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from top_symbols_e5b import SAMPLES, ShortCodeSatellite, symbol_case  # noqa: E402, F401

PILOT_LEN = 20
DATA_LEN = 10

# Neuman-Hofman codes of L5: 20 chips on the pilot, 10 on the data
PILOT_SEC = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]
DATA_SEC = [0, 0, 0, 0, 1, 1, 0, 1, 0, 1]


def build(case):
    bits = [int(b) for b in case.rng.integers(0, 2, 64)]

    # Channel 5 starts on a pilot period. Channel 40 starts at pilot chip 13 and data chip 3, so
    # its first pilot integration is 7 epochs and its first data integration is short and gives no symbol.
    plan = {
        5: (ShortCodeSatellite(1, (0x0123, 0x3ABC), (0x02F0, 0x1111), 2100.0, 600, 40, PILOT_SEC, DATA_SEC,
                               bits), 20.0),
        40: (ShortCodeSatellite(3, (0x1F00, 0x00F1), (0x3003, 0x0ACE), -1300.0, 650, 73, PILOT_SEC, DATA_SEC,
                                bits[::-1], phase=4.0), -10.0),
    }
    symbol_case(case, plan, PILOT_SEC, DATA_SEC, PILOT_LEN, DATA_LEN, 6000, 8192)
