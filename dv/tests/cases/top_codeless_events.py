"""The aiding channel and the host change things under a running codeless monitor.

In order: a run setting written in mid-integration (the run is abandoned and starts again on an
aiding epoch), a loop gain written between updates (no restart), the aiding channel stopped and
started again with a new generation, a restart command applied at its next pilot dump, a loss of
lock when the open-service signal disappears, and the monitor disabled. The records, MON_STATUS,
MON_BREAK_COUNT and MON_RECORD_COUNT must follow the model, and the records must show the breaks.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary,  # noqa: E402
                    E5B_CHIP_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402
from top_codeless_pullin import PLL_K1, PLL_K2, SLL_K1  # noqa: E402

SAMPLES = 8400
CODE_LEN = 52
AID = 20
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
GONE = 6300
REPROGRAM = 1900
STOP = 3300
START_AGAIN = 3500
RESTART = 4600
DISABLE = 8000
FLAG_AID_LOCK_LOST = 16


def satellite():
    sat = Satellite(0, (0x0311, 0x2C3C), (0x00F7, 0x0A1A), CODE_LEN, exact_doppler(-212000.0), 310, phase=0.2,
                    until=GONE)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def epoch_after(sat, sample):
    """The first open-service code epoch at or after a sample (the aiding channel's, within a few samples)."""
    chips = (sample - sat.epoch_sample) * sat.rate
    return int(math.ceil(sat.epoch_sample + math.ceil(chips / CODE_LEN) * CODE_LEN / sat.rate))


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sat = satellite()
    sat.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=0.6)], seed=15).render(case)

    # a high lock threshold and a loss count of one, so lock is lost within a few updates of GONE
    profile = fast_lock_profile()
    profile[9] = 58982 | (1 << 16)
    profile[11] = 2 | (1 << 8)
    sec = plain_secondary(case)
    case.profile(0, profile)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start, frac, phase = sat.aligned_start(450)
    words = sat.words(case, start, frac, phase, sec, doppler_error=20.0)
    case.start_channel(AID, words)
    case.monitor(aid=AID, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=round((0.6 / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32), spacing=round(2 ** 32 / 80),
                 subcarrier=4, sll_tap=4, pll_k1=PLL_K1, pll_k2=PLL_K2, sll_k1=SLL_K1, alarm_mask=FLAG_AID_LOCK_LOST,
                 ctrl=0x0107)
    case.rv(case.monitor_reg(reg.MON_STATUS))

    # a run setting in mid-integration restarts the monitor
    case.wait(REPROGRAM)
    case.w(case.monitor_reg(reg.MON_CODE_OFFSET), round(0.01 * 2 ** 32))
    case.rv(case.monitor_reg(reg.MON_STATUS))

    # a loop gain 15 samples before an integration ends changes its update and nothing else; the
    # update before was computed by the record bound, 256 samples after its integration ended
    case.wait(epoch_after(sat, REPROGRAM + 600) - 15)
    case.w(case.monitor_reg(reg.MON_SLL_K1), SLL_K1 // 2)

    # the aiding channel stopped, then started again with a new generation
    case.wait(STOP)
    case.command(AID, defs.CMD_STOP)
    case.wait(STOP + 40)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.rv(case.monitor_reg(reg.MON_BREAK_COUNT))
    case.wait(START_AGAIN)
    start, frac, phase = sat.aligned_start(START_AGAIN + 80)
    case.start_channel(AID, sat.words(case, start, frac, phase, sec, doppler_error=20.0))

    # a restart apply changes the generation on the next pilot dump
    case.wait(RESTART)
    case.command(AID, defs.CMD_RESTART)
    case.wait(RESTART + 600)
    case.rv(case.monitor_reg(reg.MON_BREAK_COUNT))

    # the open-service signal goes at GONE and the aiding channel loses lock
    case.wait(DISABLE)
    case.rv(case.monitor_reg(reg.MON_BREAK_COUNT))
    case.rv(reg.REG_LOCK_LOSS_COUNT)
    case.w(case.monitor_reg(reg.MON_CTRL), 0x0106)
    case.wait(DISABLE + 20)
    case.r(case.monitor_reg(reg.MON_STATUS), 0, 3)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.wait(SAMPLES - 50)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))

    case.check("host_log")
    case.check("read_at_least", addr=reg.REG_LOCK_LOSS_COUNT, minimum=1)
    case.check("case", module="top_codeless_events", function="check_runs", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("model")


def check_runs(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    firsts = [r["n_end"] for r in records if r["first"]]
    gens = sorted({r["gen"] for r in records})
    lost = [r for r in records if r["flags"] & FLAG_AID_LOCK_LOST]
    text = (f"{len(records)} records, runs starting their first records on {firsts}, generations {gens}, "
            f"AID_LOCK_LOST on {[r['n_end'] for r in lost]}")
    if len(firsts) < 5:
        raise harness.Failure("expected a run for the start, the run setting, the new start, the restart and the "
                              "loss of lock: " + text)
    if len(gens) != 3:
        raise harness.Failure("expected the generations of the first start, the second start and the restart: " + text)
    if len(lost) != 1 or lost[0]["n_end"] < GONE:
        raise harness.Failure("expected one record with AID_LOCK_LOST after the signal went: " + text)
    if any(STOP + 1 < r["n_end"] < START_AGAIN + 64 for r in records):
        raise harness.Failure("a record ends while the aiding channel is stopped: " + text)
    if any(r["n_end"] > DISABLE + 2 for r in records):
        raise harness.Failure("a record ends after the monitor was disabled: " + text)
    following = [r for r in records if r["n_end"] > lost[0]["n_end"]]
    if not following or not following[0]["first"]:
        raise harness.Failure("the record after the loss of lock must begin a new run: " + text)
    return text
