"""Five locked channels fill the symbol FIFO while the symbol queue is stopped: drops, event and what is kept."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, load_localparams, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 14600
CODE_LEN = 127
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_1000
# Satellites' epochs 140 samples apart, so every symbol is pushed well clear of the next one
SPACING = 140
FIRST_EPOCH = 300
# The queue is enabled again between two symbols, away from the 88-sample push window of either
RESTART = 12500
DROP_READ = 12300


def satellites(count=5, spacing=SPACING):
    inits = [((0x0123, 0x3ABC), (0x02F0, 0x1111)), ((0x1F00, 0x00F1), (0x3003, 0x0ACE)),
             ((0x0A5A, 0x1234), (0x0F0F, 0x2222)), ((0x3333, 0x0101), (0x1C1C, 0x0707)),
             ((0x2468, 0x1357), (0x0246, 0x3579))]
    dopplers = [1200.0, -900.0, 300.0, -1500.0, 700.0]
    return {channel: Satellite(channel % 4, pilot, data, CODE_LEN, dopplers[channel], FIRST_EPOCH + spacing * channel,
                               phase=0.4 * channel)
            for channel, (pilot, data) in enumerate(inits[:count])}


def gap_after(sats, sample):
    """A sample 100 samples after a dump at or after `sample`, with the next dump at least 120 samples later."""
    period = CODE_LEN / sats[0].rate
    dumps = sorted(sat.epoch_sample + k * period for sat in sats.values() for k in range(200))
    for before, after in zip(dumps, dumps[1:]):
        if before >= sample and after - before > 120:
            return int(before + 100)
    raise ValueError("no gap")


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=60, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    sats = satellites()
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_QUEUE_FULL)

    # Stop the symbol queue before any symbol, so the FIFO collects them
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    case.w(case.queue_reg(1, reg.Q_CTRL), 0)
    case.r(case.queue_reg(1, reg.Q_DROP_COUNT), 0)

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))

    # The 65th symbol onward is dropped while the queue stays stopped
    case.wait(DROP_READ)
    case.rv(case.queue_reg(1, reg.Q_DROP_COUNT))
    case.rv(reg.REG_INT_STATUS)
    case.r(case.queue_reg(1, reg.Q_WRITE_IDX), 0)
    case.r(case.queue_reg(1, reg.Q_STATUS), 0)

    # Enabled again, the queue writes the 64 held symbols and then the new ones
    case.wait(gap_after(sats, RESTART))
    case.w(case.queue_reg(1, reg.Q_CTRL), 1)
    case.wait(SAMPLES - 200)
    case.rv(case.queue_reg(1, reg.Q_DROP_COUNT))
    case.rv(case.queue_reg(1, reg.Q_WRITE_IDX))
    case.r(case.queue_reg(1, reg.Q_STATUS), 0)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("read_at_least", addr=case.queue_reg(1, reg.Q_DROP_COUNT), minimum=5)
    case.check("read_at_least", addr=case.queue_reg(1, reg.Q_WRITE_IDX), minimum=0)
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(sats), min_count=70)
    case.check("case", module="top_sym_fifo_full", function="check_kept")
    case.check("model")


def check_kept(directory, check, checker):
    """The ring starts with exactly the 64 symbols the model kept, and the symbol write index covers all written."""
    sys.path.insert(0, str(checker.REPO / "dv" / "model"))
    from jndmodel.top import replay
    from jndmodel.meas import SYMBOL_FIFO_RECORDS

    expected = replay(str(directory))
    segment = expected.segments[0]
    dropped = segment.symbol_fifo.keys()
    if not dropped:
        raise checker.Failure("the model drops no symbol, so the case does not fill the FIFO")
    restart = segment.host.queues[1].switches[-1][0]
    held = sorted((s["sample"], s["channel"]) for s in segment.symbols
                  if s["sample"] < restart and (s["sample"], s["channel"]) not in dropped)
    if len(held) != SYMBOL_FIFO_RECORDS:
        raise checker.Failure(f"the model holds {len(held)} symbols at the restart, expected a full FIFO")
    words = []
    for burst in checker.bursts(directory):
        if burst["resp"] == 0 and SYMBOL_BASE <= burst["addr"] < SYMBOL_BASE + SYMBOL_SIZE:
            words.extend(burst["data"])
    seen = [(words[k] & ((1 << 48) - 1), (words[k] >> 48) & 0x3F) for k in range(0, len(words), 2)]
    if sorted(seen[:SYMBOL_FIFO_RECORDS]) != held:
        raise checker.Failure("the first 64 records in the ring are not the 64 symbols held in the FIFO")
    reg = load_localparams("jnd_regs.vh")
    address = reg.Q_BASE + reg.Q_STRIDE + reg.Q_WRITE_IDX
    reads = [e for e in checker.host_log(directory) if e["command"] == "RV" and e["addr"] == address]
    if not reads:
        raise checker.Failure("no WRITE_IDX read")
    answered = sum(len(b["data"]) for b in checker.bursts(directory)
                   if b["resp"] == 0 and SYMBOL_BASE <= b["addr"] < SYMBOL_BASE + SYMBOL_SIZE
                   and b["b_cycle"] < reads[-1]["cycle"])
    if reads[-1]["data"] != 8 * answered:
        raise checker.Failure(f"WRITE_IDX read {reads[-1]['data']}, {answered} words answered before the read")
    return f"{len(held)} held symbols first in the ring, {len(dropped)} dropped, {len(seen)} written"
