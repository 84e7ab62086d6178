"""A reset in mid-integration under a running codeless monitor, then the monitor programmed again.

The reset falls 70 samples after an integration ends, while its record may still be on its way to
memory. Afterwards every monitor register reads 0, the first
access after the reset goes to the monitor's window, and the new records start again from sequence
number 0 with FIRST set. Records before the reset must match the model up to the reset, and those
after it from the new programming on.
"""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, code_rate_word, exact_doppler, plain_secondary,  # noqa: E402
                    E5B_CHIP_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 6000
CODE_LEN = 52
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_8000
RESET_CYCLES = 11
RESET_AFTER = 2200


def satellite(fe_input=3):
    sat = Satellite(fe_input, (0x0456, 0x1234), (0x0321, 0x0FED), CODE_LEN, exact_doppler(97000.0), 200, phase=1.3)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def program(case, sat, channel, earliest, offset, ctrl, aid_extra=0):
    case.profile(0, fast_lock_profile())
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    sec = plain_secondary(case)
    start, frac, phase = sat.aligned_start(earliest, offset)
    case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=15.0))
    case.monitor(aid=channel | aid_extra, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=round((-0.4 / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32), spacing=round(2 ** 32 / 80),
                 subcarrier=4, ctrl=ctrl)


def build(case):
    reg = case.reg
    case.noise(SAMPLES + 64)
    sat = satellite()
    sat.render(case)
    copy = satellite(2)
    copy.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=-0.4)], seed=16).render(case)

    program(case, sat, 62, 420, 0, 0x0101)
    # aligned_start gives an open-service epoch, which is where the aiding channel's integrations end
    reset_sample = sat.aligned_start(RESET_AFTER)[0] + 70
    case.wait(reset_sample)
    case.reset(RESET_CYCLES)

    # the first access after the release goes to the monitor, and the window reads as reset
    case.r(case.monitor_reg(reg.MON_CTRL), 0)
    for offset in (reg.MON_AID, reg.MON_SPACING, reg.MON_PLL_K1, reg.MON_ALARM_MASK, reg.MON_STATUS,
                   reg.MON_RECORD_COUNT, reg.MON_BREAK_COUNT):
        case.r(case.monitor_reg(offset), 0)
    # WAIT then RESET puts cycle 0 of the new count at 8 * reset_sample + 3 + RESET_CYCLES
    released = (8 * reset_sample + 3 + RESET_CYCLES) // 8
    program(case, copy, 7, 300, released, 0x0201, (3 << reg.MON_AID_INPUT_LSB) | (1 << reg.MON_AID_OWN_INPUT))
    case.wait(SAMPLES - released - 100)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.rv(case.monitor_reg(reg.MON_STATUS))

    case.check("host_log")
    case.check("case", module="top_codeless_reset", function="check_sequence", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("model")


def check_sequence(directory, check, harness):
    before = harness.monitor_records(directory, check["ring_base"], check["ring_size"], segment=0)
    after = harness.monitor_records(directory, check["ring_base"], check["ring_size"], segment=1)
    if len(before) < 4 or len(after) < 4:
        raise harness.Failure(f"{len(before)} records before the reset and {len(after)} after it")
    for name, records in (("before", before), ("after", after)):
        if [r["seq"] for r in records] != list(range(len(records))) or not records[0]["first"]:
            raise harness.Failure(f"records {name} the reset have sequence numbers {[r['seq'] for r in records]}")
    if {r["channel"] for r in after} != {7} or {r["int_len"] for r in after} != {2}:
        raise harness.Failure("records after the reset do not follow the new programming")
    # the monitored component is on input 3 only, so the prompt stands out only if OWN_INPUT took it
    prompt = sum(r["m_p"] << r["shift"] for r in after[1:])
    far = sum(r["m_off"] << r["shift"] for r in after[1:])
    if prompt < 2 * far:
        raise harness.Failure(f"after the reset the prompt ({prompt}) is not twice delays 0 and 20 together ({far})")
    return (f"{len(before)} records before the reset and {len(after)} after it, each numbered from 0; after it the "
            f"prompt is {prompt / max(far, 1):.1f} times delays 0 and 20 together")
