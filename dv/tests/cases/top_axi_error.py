"""An error response halts the measurement queue before the write index moves, and clearing the halt rewrites the set."""

SAMPLES = 1400
RING_BASE = 0x0003_0000
RING_SIZE = 0x0000_4000


def build(case):
    reg = case.reg
    case.params.update(axi_latency=30, axi_aw_stall=15, axi_w_stall=15, axi_b_stall=15, axi_error_at=[37])
    case.noise(SAMPLES + 64)
    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_AXI_ERROR)
    case.epochs(200, 4096)
    case.wait(700)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0x1 | (case.defs.RESP_SLVERR << reg.QSTAT_BRESP_LSB), 0x7)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 0)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_AXI_ERROR, (1 << reg.INT_AXI_ERROR) | (1 << reg.INT_MEAS))
    case.w(case.queue_reg(0, reg.Q_CTRL), 0x3)
    case.wait(1300)
    case.r(case.queue_reg(0, reg.Q_STATUS), 0, 0x1)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)
    case.r(reg.REG_EPOCH_DROP_COUNT, 0)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=200, period=4096, idle_channels=list(range(64)))])
    case.check("model")
