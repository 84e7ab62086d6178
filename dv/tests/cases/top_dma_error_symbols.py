"""An error response on a symbol record halts the symbol queue, and clearing the halt rewrites that record."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import load_localparams, plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, satellites  # noqa: E402

SAMPLES = 6500
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_1000
# Only the symbol queue writes, so beat 5 belongs to the third symbol record
ERROR_BEAT = 5
HALT_READ = 3600
CLEAR = 3700


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=40, axi_aw_stall=15, axi_w_stall=15, axi_b_stall=15, axi_error_at=[ERROR_BEAT])
    sats = {channel: sat for channel, sat in satellites().items() if channel in (0, 2)}
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    case.w(reg.REG_INT_ENABLE, (1 << reg.INT_AXI_ERROR) | (1 << reg.INT_SYMBOL))
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))

    # Halted with the failing response, the write index on the failed record's start
    case.wait(HALT_READ)
    status = case.queue_reg(1, reg.Q_STATUS)
    case.r(status, (1 << reg.QSTAT_HALTED) | (defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB), 0x7)
    case.rv(case.queue_reg(1, reg.Q_WRITE_IDX))
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR, 1 << reg.INT_AXI_ERROR)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR)

    # A clear without a halt is ignored, so the second clear changes nothing
    case.wait(CLEAR)
    case.w(case.queue_reg(1, reg.Q_CTRL), 0x3)
    case.r(case.queue_reg(1, reg.Q_CTRL), 1, 0x3)
    # The kept bresp stays after the clear
    case.wait(CLEAR + 200)
    case.r(status, defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB, 0x7)
    case.w(case.queue_reg(1, reg.Q_CTRL), 0x3)
    case.r(status, defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB, 0x7)
    case.wait(SAMPLES - 150)
    case.r(status, defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB, 0x7)
    case.r(case.queue_reg(1, reg.Q_DROP_COUNT), 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_AXI_ERROR)
    case.rv(case.queue_reg(1, reg.Q_WRITE_IDX))

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(sats), min_count=12)
    case.check("case", module="top_dma_error_symbols", function="check_halt")
    case.check("model")


def check_halt(directory, check, checker):
    """The halt read shows the failed record's start, and the first burst after the clear rewrites it."""
    reg = load_localparams("jnd_regs.vh")
    address = reg.Q_BASE + reg.Q_STRIDE + reg.Q_WRITE_IDX
    reads = [e for e in checker.host_log(directory) if e["command"] == "RV" and e["addr"] == address]
    if len(reads) != 2:
        raise checker.Failure(f"{len(reads)} WRITE_IDX reads, expected 2")
    ring = [b for b in checker.bursts(directory) if SYMBOL_BASE <= b["addr"] < SYMBOL_BASE + SYMBOL_SIZE]
    failed = [k for k, b in enumerate(ring) if b["resp"] != 0]
    if len(failed) != 1:
        raise checker.Failure(f"{len(failed)} bursts answered with an error, expected exactly one")
    record = (ring[failed[0]]["addr"] - SYMBOL_BASE) // 16 * 16
    if reads[0]["data"] != record:
        raise checker.Failure(f"WRITE_IDX read {reads[0]['data']} while halted, failed record starts at {record}")
    clear = [e for e in checker.host_log(directory) if e["command"] == "W"
             and e["addr"] == reg.Q_BASE + reg.Q_STRIDE + reg.Q_CTRL and e["data"] == 3][0]
    after = [b for b in ring[failed[0] + 1:] if b["aw_cycle"] > clear["cycle"]]
    if not after or after[0]["addr"] - SYMBOL_BASE != record:
        first = hex(after[0]["addr"]) if after else None
        raise checker.Failure(f"first burst after the clear at {first}, expected the failed record at offset {record}")
    answered = sum(len(b["data"]) for b in ring[failed[0] + 1:]
                   if b["resp"] == 0 and b["aw_cycle"] > clear["cycle"] and b["b_cycle"] < reads[1]["cycle"])
    if reads[1]["data"] != record + 8 * answered:
        raise checker.Failure(f"final WRITE_IDX {reads[1]['data']}, expected {record + 8 * answered}")
    return f"halted at offset {record}, rewritten from there, {answered} words after the clear"
