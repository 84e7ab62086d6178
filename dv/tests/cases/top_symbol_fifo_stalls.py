"""A slow memory alone fills the symbol FIFO under 64 symbol channels and the monitor."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import E5B_CHIP_RATE, Satellite, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 10400
CODE_LEN = 127
AID_CODE_LEN = 200
SYMBOL_BASE = 0x0008_0000
SYMBOL_SIZE = 0x0001_0000
SYMBOL_SATELLITES = 7
CHANNELS_PER_SATELLITE = 9
AID_CHANNEL = 63
# The symbol channels dump within 30 samples of each other. The monitor's records end every
# 1,100 samples, so they meet the bunches of 63 symbols (every 698 samples) at changing phases.
FIRST_EPOCH = 400
BUNCH_SPREAD = 5
START_AFTER = 2400
MONITOR_CTRL = 1 | (1 << 8)
# Long write latency and B responses held back: places stay held until their response, and the
# symbol queue writes one record a burst, so eight bursts in flight drain about one bunch a period
MEMORY = dict(axi_latency=600, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=50)
# A symbol is pushed within 88 samples of its dump and a record's entry 0 within 256 of its end
SYMBOL_PUSH = 88
RECORD_PUSH = 256 + 26


def symbol_satellites():
    rng = np.random.default_rng(61)
    sats = []
    for index in range(SYMBOL_SATELLITES):
        inits = [int(v) for v in rng.integers(1, 1 << 14, 4)]
        sats.append(Satellite(index % 4, inits[:2], inits[2:], CODE_LEN, float(rng.uniform(-2500, 2500)),
                              FIRST_EPOCH + BUNCH_SPREAD * index, amplitude=0.9, phase=float(rng.uniform(0, 6.3))))
    return sats


def aid_satellite():
    return Satellite(3, (0x1F00, 0x00F1), (0x3003, 0x0ACE), AID_CODE_LEN, -1700.0, 777, amplitude=1.2, phase=0.5)


def quiet_sample(sats, aid, before):
    """The latest sample before `before` with no symbol dump in the 120 samples up to it and no
    monitor record ending in the 300 samples up to it, so the drop counters are settled."""
    period = CODE_LEN / E5B_CHIP_RATE
    aid_period = AID_CODE_LEN / E5B_CHIP_RATE
    dumps = [sat.epoch_sample + k * period for sat in sats for k in range(40)]
    ends = [aid.epoch_sample + k * aid_period for k in range(30)]
    for sample in range(before, 0, -1):
        if not any(sample - 120 <= d <= sample for d in dumps) and not any(sample - 300 <= e <= sample for e in ends):
            return sample
    raise ValueError("no quiet sample")


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(MEMORY)
    case.params["memory_drops"] = 1
    case.params["host_skew"] = 0
    case.noise(SAMPLES + 64)
    sats = symbol_satellites()
    aid = aid_satellite()
    for sat in sats + [aid]:
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_QUEUE_FULL)
    case.queue(defs.Q_SYM, SYMBOL_BASE, SYMBOL_SIZE)

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel in range(AID_CHANNEL):
        sat = sats[channel // CHANNELS_PER_SATELLITE]
        start, frac, phase = sat.aligned_start(START_AFTER)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=4.0, warm=warm))
    start, frac, phase = aid.aligned_start(START_AFTER)
    case.start_channel(AID_CHANNEL, aid.words(case, start, frac, phase, sec, doppler_error=-30.0, warm=warm))
    case.monitor(aid=AID_CHANNEL | (aid.fe_input << reg.MON_AID_INPUT_LSB), chip_ratio=4096, carr_ratio=0x8000,
                 subcarrier=1, spacing=0x0CCC_CCCD, ctrl=MONITOR_CTRL)
    case.r(reg.REG_REFUSED_COUNT, 0)

    # Everything stopped between two bunches, and the counters read once the FIFO has drained, so
    # every entry not in memory by the end was dropped
    case.wait(quiet_sample(sats, aid, SAMPLES - 1300))
    case.w(case.monitor_reg(reg.MON_CTRL), 0)
    for channel in range(64):
        case.command(channel, defs.CMD_STOP)
    case.wait(SAMPLES - 250)
    case.rv(case.queue_reg(defs.Q_SYM, reg.Q_DROP_COUNT))
    case.rv(case.monitor_reg(reg.MON_DROP_COUNT))
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    case.r(case.queue_reg(defs.Q_SYM, reg.Q_STATUS), 0)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_QUEUE_FULL, 1 << reg.INT_QUEUE_FULL)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(range(64)), min_count=200,
               monitor_entries=True)
    case.check("case", module="top_symbol_fifo_stalls", function="check_drops")
    case.check("model")


def check_drops(directory, check, lib):
    """Both kinds of drop happened, records were also admitted, and the queue never halted."""
    from jndmodel import regs

    log = lib.host_log(Path(directory))
    value = {}
    for name, addr in (("symbol", regs.queue(1, regs.Q_DROP_COUNT)),
                       ("monitor", regs.CODELESS_WINDOW + regs.MON_DROP_COUNT),
                       ("records", regs.CODELESS_WINDOW + regs.MON_RECORD_COUNT)):
        reads = [e for e in log if e["command"] == "RV" and e["addr"] == addr and e["resp"] == "OKAY"]
        if not reads:
            raise lib.Failure(f"no {name} counter read")
        value[name] = reads[-1]["data"]
    words = [w for b in lib.bursts(Path(directory))
             if SYMBOL_BASE <= b["addr"] < SYMBOL_BASE + SYMBOL_SIZE for w in b["data"]]
    if any(b["resp"] for b in lib.bursts(Path(directory))):
        raise lib.Failure("a burst was answered with an error")
    headers = sum(1 for k in range(0, len(words), 2) if lib.field(words[k], 56, 8) == 0x43
                  and lib.field(words[k], 48, 8) == 0)
    symbol_drops = value["symbol"] - value["monitor"]
    if value["monitor"] < 1 or headers < 1 or symbol_drops < 1:
        raise lib.Failure(f"{value['monitor']} monitor records dropped, {headers} written, {symbol_drops} symbols "
                          "dropped: the case must show each")
    return (f"{value['records']} monitor records, {headers} in memory and {value['monitor']} dropped whole; "
            f"{symbol_drops} symbols dropped")
