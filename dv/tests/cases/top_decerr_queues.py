"""DECERR on one burst of each queue: each halts alone, keeps DECERR and rewrites its record after the clear."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import defs  # noqa: E402
from tbcase import e5b_code, plain_secondary, tracking_profile  # noqa: E402
from top_sym_fifo_full import CODE_LEN, satellites  # noqa: E402

SAMPLES = 6200
DECERR = 0b11
MEAS_BASE = 0x0003_0000
MEAS_SIZE = 0x0000_4000
SYMBOL_BASE = 0x0005_0000
SYMBOL_SIZE = 0x0000_1000
ACQ_RECORD_BYTES = defs.ACQ_WORDS * 8
SYMBOL_BYTES = 16
EPOCH_START = 900
EPOCH_PERIOD = 4096
REQUESTS = 6

# The memory answers DECERR to the first burst that covers each of these addresses: a word inside
# the first measurement set, the third symbol record and the third acquisition record
DECERR_ADDRESSES = {
    defs.Q_MEAS: MEAS_BASE + 0x300,
    defs.Q_SYM: SYMBOL_BASE + 2 * SYMBOL_BYTES + 8,
    defs.Q_ACQ: acqcase.ACQ_RING_BASE + 2 * ACQ_RECORD_BYTES,
}
HALT_READ = 2600
# Each queue is cleared on its own, the acquisition queue first
CLEAR = {defs.Q_ACQ: 2700, defs.Q_MEAS: 2900, defs.Q_SYM: 3100}


def invalid_request():
    return acqcase.request_words(log2n=12, segments=1, quant=1, code_len=1023, code=e5b_code(0x05A5, 0x2B1C),
                                 coarse_first=-(1 << 12), fine_count=1, coarse_count=1)


def build(case):
    reg = case.reg
    case.params.update(axi_latency=40, axi_aw_stall=15, axi_w_stall=15, axi_b_stall=15,
                       axi_decerr_addr=sorted(DECERR_ADDRESSES.values()))
    sats = {channel: sat for channel, sat in satellites().items() if channel in (0, 2)}
    case.noise(SAMPLES + 64)
    for sat in sats.values():
        sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(CODE_LEN / 10.23e6)
    profile[9] = 32768 | (1 << 16)
    case.profile(0, profile)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_AXI_ERROR)
    case.queue(defs.Q_MEAS, MEAS_BASE, MEAS_SIZE)
    case.queue(defs.Q_SYM, SYMBOL_BASE, SYMBOL_SIZE)
    host = acqcase.AcqHost(case)
    host.ring()

    warm = (3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG)
    for channel, sat in sats.items():
        start, frac, phase = sat.aligned_start(500 + 20 * channel)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=5.0, warm=warm))
    case.epochs(EPOCH_START, EPOCH_PERIOD)
    host.stage(invalid_request())
    for index in range(REQUESTS):
        case.wait(200 + 20 * index)
        host.push()

    # All three halted, each with DECERR and its index on the failed record
    case.wait(HALT_READ)
    for queue in DECERR_ADDRESSES:
        case.r(case.queue_reg(queue, reg.Q_STATUS), (1 << reg.QSTAT_HALTED) | (DECERR << reg.QSTAT_BRESP_LSB), 0x7)
        case.rv(case.queue_reg(queue, reg.Q_WRITE_IDX))
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR, 1 << reg.INT_AXI_ERROR)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR)

    # A clear resumes only its own queue, and the kept bresp stays
    for queue, at in sorted(CLEAR.items(), key=lambda item: item[1]):
        case.wait(at)
        case.w(case.queue_reg(queue, reg.Q_CTRL), 0x3)
        case.wait(at + 100)
        for other in DECERR_ADDRESSES:
            case.rv(case.queue_reg(other, reg.Q_STATUS))
            case.rv(case.queue_reg(other, reg.Q_WRITE_IDX))

    # A second clear without a halt changes nothing
    case.wait(CLEAR[defs.Q_SYM] + 300)
    for queue in DECERR_ADDRESSES:
        case.w(case.queue_reg(queue, reg.Q_CTRL), 0x3)
        case.r(case.queue_reg(queue, reg.Q_STATUS), DECERR << reg.QSTAT_BRESP_LSB, 0x7)

    case.wait(SAMPLES - 150)
    for queue in DECERR_ADDRESSES:
        case.rv(case.queue_reg(queue, reg.Q_STATUS))
        case.rv(case.queue_reg(queue, reg.Q_WRITE_IDX))
        case.r(case.queue_reg(queue, reg.Q_DROP_COUNT), 0)
    case.r(reg.REG_EPOCH_DROP_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_AXI_ERROR)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("meas_sets", ring_base=MEAS_BASE, ring_size=MEAS_SIZE,
               groups=[dict(count=2, start=EPOCH_START, period=EPOCH_PERIOD)])
    case.check("case", module="top_decerr_queues", function="check_errors")
    case.check("model")


def check_errors(directory, check, lib):
    """One DECERR per queue, on the listed address, and the failed record written first after the clear."""
    from jndmodel import meas, queues, regs, top

    bursts = meas.read_bursts(str(Path(directory) / "axi_writes.txt"), str(Path(directory) / "axi_times.txt"))
    accesses = top.read_host_log(str(Path(directory) / "host_log.txt"))[0].accesses
    rings = {defs.Q_MEAS: (MEAS_BASE, MEAS_SIZE), defs.Q_SYM: (SYMBOL_BASE, SYMBOL_SIZE),
             defs.Q_ACQ: (acqcase.ACQ_RING_BASE, acqcase.ACQ_RING_SIZE)}
    sizes = queues.record_sizes()
    summary = []
    for queue, (base, size) in rings.items():
        ring = [b for b in bursts if base <= b.addr < base + size]
        failed = [b for b in ring if b.resp != 0]
        if len(failed) != 1 or failed[0].resp != DECERR:
            raise lib.Failure(f"queue {queue}: responses {[b.resp for b in failed]} other than OKAY, "
                              "expected one DECERR")
        target = DECERR_ADDRESSES[queue]
        if not failed[0].addr <= target < failed[0].addr + 8 * len(failed[0].data):
            raise lib.Failure(f"queue {queue}: DECERR on the burst at {failed[0].addr:#x}, not on {target:#x}")
        config = top.QueueConfig(base=base, size=size)
        track = queues.QueueTrack.replay(queue, config, ring, accesses, sizes[queue])
        if track.problems or track.halts != 1:
            raise lib.Failure(f"queue {queue}: {track.halts} halts; " + "; ".join(track.problems))
        record = (failed[0].addr - base) // sizes[queue] * sizes[queue]
        clear = [a for a in accesses if a.cmd == "W" and a.addr == regs.queue(queue, regs.Q_CTRL) and a.data == 3][0]
        after = [b for b in ring if b.aw_cycle > clear.cycle]
        if not after or after[0].addr - base != record:
            raise lib.Failure(f"queue {queue}: first burst after the clear at "
                              f"{hex(after[0].addr) if after else None}, expected ring offset {record:#x}")
        summary.append(f"queue {queue} halted on offset {record:#x} and resumed there")
    return ", ".join(summary)
