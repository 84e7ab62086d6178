"""A small symbol ring fills, the queue waits, the FIFO fills behind it and drops, and READ_IDX lets it go on."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import load_localparams, plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, gap_after, satellites  # noqa: E402

SAMPLES = 23600
SYMBOL_BASE = 0x0004_0000
# 15 records of 16 bytes fit: the space used plus a record must stay below the ring size
SYMBOL_SIZE = 0x100
RECORDS_FIT = 15
FIRST_FREE = 21300
SECOND_FREE = 22000


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=60, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    # Three satellites 233 samples apart leave room for the host's reads and READ_IDX writes outside the
    # 88 samples in which a symbol may still be on its way to the FIFO
    sats = satellites(count=3, spacing=233)
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_QUEUE_FULL)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))

    # The ring is full and the FIFO behind it too
    first = gap_after(sats, FIRST_FREE)
    case.wait(first)
    case.r(case.queue_reg(1, reg.Q_WRITE_IDX), RECORDS_FIT * 16)
    case.r(case.queue_reg(1, reg.Q_STATUS), 0)
    case.rv(case.queue_reg(1, reg.Q_DROP_COUNT))
    case.rv(reg.REG_INT_STATUS)

    # Each READ_IDX write frees the whole ring, and 15 waiting symbols go out
    case.w(case.queue_reg(1, reg.Q_READ_IDX), RECORDS_FIT * 16)
    case.wait(gap_after(sats, SECOND_FREE))
    case.w(case.queue_reg(1, reg.Q_READ_IDX), (2 * RECORDS_FIT * 16) % SYMBOL_SIZE)
    case.wait(SAMPLES - 200)
    case.rv(case.queue_reg(1, reg.Q_DROP_COUNT))
    case.r(case.queue_reg(1, reg.Q_WRITE_IDX), (3 * RECORDS_FIT * 16) % SYMBOL_SIZE)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("read_at_least", addr=case.queue_reg(1, reg.Q_DROP_COUNT), minimum=3)
    case.check("ring_bursts", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE)
    case.check("case", module="top_sym_ring_full", function="check_order")
    case.check("model")


def check_order(directory, check, checker):
    """45 records in the ring's write order, with no record started while the ring had no room for it."""
    reg = load_localparams("jnd_regs.vh")
    reads = [e for e in checker.host_log(directory) if e["command"] == "W"
             and e["addr"] == reg.Q_BASE + reg.Q_STRIDE + reg.Q_READ_IDX]
    frees = [e["cycle"] for e in reads[1:]]
    ring = [b for b in checker.bursts(directory) if SYMBOL_BASE <= b["addr"] < SYMBOL_BASE + SYMBOL_SIZE]
    records = sum(len(b["data"]) for b in ring) // 2
    if records != 3 * RECORDS_FIT:
        raise checker.Failure(f"{records} records written, expected three ring fills of {RECORDS_FIT}")
    written = 0
    for burst in ring:
        allowed = RECORDS_FIT * (1 + sum(1 for cycle in frees if cycle <= burst["aw_cycle"]))
        written += len(burst["data"]) // 2
        if written > allowed:
            raise checker.Failure(f"record {written} started at cycle {burst['aw_cycle']}, before READ_IDX made room")
    return f"{records} records, none ahead of the room READ_IDX gave"
