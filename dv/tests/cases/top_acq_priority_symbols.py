"""Acquisition records wait while symbol and monitor entries collected in the symbol FIFO are written."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import defs, regs  # noqa: E402
from tbcase import e5b_code, plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, gap_after, satellites  # noqa: E402

SAMPLES = 4400
SYMBOL_BASE = 0x0006_0000
SYMBOL_SIZE = 0x0000_2000
SYMBOL_BYTES = 16
RECORD_BYTES = defs.ACQ_WORDS * 8
RECORDS = 8
AID_CHANNEL = 0
# Two aiding epochs per monitor record, so one record collects while the queue is stopped
MONITOR_CTRL = 1 | (2 << 8)
ENABLE_AFTER = 2700
ENTRY_PUSH_CYCLES = 700
MONITOR_RECORD_CYCLES = 2048 + 26 * 8


def build(case):
    reg = case.reg
    case.params.update(axi_latency=200, axi_aw_stall=30, axi_w_stall=30, axi_b_stall=30)
    sats = satellites(count=3)
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)

    # Both queues stopped before anything reaches them, so their FIFOs collect
    case.queue(defs.Q_SYM, SYMBOL_BASE, SYMBOL_SIZE)
    case.w(case.queue_reg(defs.Q_SYM, reg.Q_CTRL), 0)
    for offset, value in ((reg.Q_RING_BASE, acqcase.ACQ_RING_BASE), (reg.Q_RING_SIZE, acqcase.ACQ_RING_SIZE),
                          (reg.Q_READ_IDX, 0)):
        case.w(case.queue_reg(defs.Q_ACQ, offset), value)

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))
    case.monitor(aid=AID_CHANNEL, chip_ratio=4096, carr_ratio=0x8000, subcarrier=1, spacing=0x0CCC_CCCD,
                 ctrl=MONITOR_CTRL)

    host = acqcase.AcqHost(case)
    host.stage(acqcase.request_words(log2n=12, segments=1, quant=1, code_len=1023, code=e5b_code(0x05A5, 0x2B1C),
                                     coarse_first=-(1 << 12), fine_count=1, coarse_count=1))
    case.wait(300)
    for _ in range(RECORDS):
        host.push()

    # Symbol queue first, then the acquisition queue, between two symbols
    enable = gap_after(sats, ENABLE_AFTER)
    case.wait(enable)
    case.w(case.queue_reg(defs.Q_SYM, reg.Q_CTRL), 1)
    case.w(case.queue_reg(defs.Q_ACQ, reg.Q_CTRL), 1)
    acqcase.poll(case, case.queue_reg(defs.Q_ACQ, reg.Q_WRITE_IDX), RECORDS * RECORD_BYTES, 0xFFFFFFFF, SAMPLES - 200)
    case.wait(SAMPLES - 150)
    case.r(case.queue_reg(defs.Q_ACQ, reg.Q_DROP_COUNT), 0)
    case.r(case.queue_reg(defs.Q_SYM, reg.Q_DROP_COUNT), 0)

    case.check("host_log")
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(sats), min_count=8,
               monitor_entries=True)
    case.check("case", module="top_acq_priority_symbols", function="check_order")
    case.check("model")


def check_order(directory, check, lib):
    """No acquisition burst starts until the last burst of the entries that waited in the symbol FIFO."""
    log = lib.host_log(Path(directory))
    control = regs.queue(defs.Q_SYM, regs.Q_CTRL)
    enable = [e for e in log if e["command"] == "W" and e["addr"] == control and e["data"] == 1][-1]
    bursts = [b for b in lib.bursts(Path(directory)) if b["segment"] == 0]
    symbol = [b for b in bursts if SYMBOL_BASE <= b["addr"] < SYMBOL_BASE + SYMBOL_SIZE]
    acq = [b for b in bursts if acqcase.ACQ_RING_BASE <= b["addr"] < acqcase.ACQ_RING_BASE + acqcase.ACQ_RING_SIZE]
    if len(acq) != RECORDS:
        raise lib.Failure(f"{len(acq)} acquisition bursts, expected {RECORDS}")

    # Entries pushed for certain before the enable: symbols by their dump sample, monitor entries by the record end
    waiting = 0
    monitor = 0
    words = [w for b in symbol for w in b["data"]]
    record_end = None
    for index in range(0, len(words), 2):
        word = words[index]
        kind = lib.field(word, 56, 8)
        stamp = lib.field(word, 0, 48)
        if kind == 0x43 and lib.field(word, 48, 8) == 0:
            record_end = stamp
        if kind == 0x43:
            stamp = record_end
        settle = ENTRY_PUSH_CYCLES if kind == 0x53 else MONITOR_RECORD_CYCLES
        if stamp is not None and 8 * stamp + settle < enable["cycle"]:
            waiting += 1
            monitor += kind == 0x43
    if monitor < 26 or waiting - monitor < 4:
        raise lib.Failure(f"{waiting} entries waited for the enable, {monitor} of them monitor entries; the case "
                          "needs a monitor record and several symbols waiting")

    # The burst that writes the last waiting entry
    written = 0
    last = None
    for burst in symbol:
        written += len(burst["data"]) // 2
        if written >= waiting:
            last = burst
            break
    early = [b["aw_cycle"] for b in acq if b["aw_cycle"] <= last["aw_cycle"]]
    if early:
        raise lib.Failure(f"acquisition bursts started in cycles {early}, before the last burst of the {waiting} "
                          f"waiting symbol entries (cycle {last['aw_cycle']})")
    return (f"{waiting} symbol-queue entries ({monitor} from the monitor) written by cycle {last['aw_cycle']}, "
            f"first acquisition burst in cycle {min(b['aw_cycle'] for b in acq)}")
