"""Reset in mid-traffic on both AXI ports, then an access in the first cycle after reset and a clean restart."""

SAMPLES = 1150
RING_BASE = 0x0002_0000
RING_SIZE = 0x0001_0000


def build(case):
    reg = case.reg
    case.params.update(axi_latency=60, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.noise(4000)

    # An idle epoch on sample 200 keeps the master busy around cycle 1,700
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(200, 4096)
    case.w(reg.REG_SCRATCH, 0x600DF00D)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_MEAS)

    # The reset lands while bursts are outstanding and a host read is in flight
    case.reset(11, at_cycle=1750)
    for _ in range(400):
        case.rv(reg.REG_SCRATCH)

    # First accesses after the release, then reset values
    case.r(reg.REG_SCRATCH, 0)
    case.r(reg.REG_INT_ENABLE, 0)
    case.r(reg.REG_EPOCH_CTRL, 0)
    case.r(case.queue_reg(0, reg.Q_CTRL), 0)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 0)
    case.r(case.queue_reg(0, reg.Q_RING_BASE), 0)
    case.r(reg.REG_INT_STATUS, 0, 0x7FF07)
    case.wait(4)
    for k in range(4):
        case.rv(case.cond_reg(k, reg.COND_STROBE))

    # The block restarts from scratch
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(300, 4096)
    case.wait(850)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0)

    case.check("host_log", allow_lost=True, need_lost=True)
    case.check("reset_hit_master")
    case.check("reads_by_segment", addr=reg.REG_SCRATCH, values={"0": 0x600DF00D, "1": 0})
    case.check("strobe_regs", min_reads=4)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(segment=1, count=1, start=300, period=4096, idle_channels=list(range(64)))])
