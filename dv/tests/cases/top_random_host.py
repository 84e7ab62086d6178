"""Random host programming on a fixed seed: RW registers with byte strobes, RO and unmapped accesses, read-back."""

SAMPLES = 1500


def plain_registers(case):
    """Plain RW registers and the bits that read back."""
    reg = case.reg
    table = {
        reg.REG_SCRATCH: 0xFFFFFFFF,
        reg.REG_INT_ENABLE: reg.INT_MASK,
        reg.REG_EPOCH_START_LO: 0xFFFFFFFF,
        reg.REG_EPOCH_START_HI: 0xFFFFFFFF,
        reg.REG_EPOCH_PERIOD: 0xFFFFFFFF,
        reg.REG_PPS_NEXT_LO: 0xFFFFFFFF,
        reg.REG_PPS_NEXT_HI: 0xFFFFFFFF,
        reg.REG_PPS_PERIOD: 0xFFFFFFFF,
        reg.REG_PPS_WIDTH: 0xFFFFFFFF,
        reg.REG_SCODE_ADDR: 0x7F,
        reg.REG_LOOP_DBG_ADDR: reg.LOOP_DBG_ADDR_MASK,
    }
    for k in range(4):
        table[case.cond_reg(k, reg.COND_CTRL)] = reg.COND_CTRL_MASK
        table[case.cond_reg(k, reg.COND_NCO_RATE)] = 0xFFFFFFFF
        table[case.cond_reg(k, reg.COND_HIST_ADDR)] = 0x1F
    for profile in range(8):
        for word in range(16):
            table[reg.PROF_BASE + reg.PROF_STRIDE * profile + 4 * word] = 0xFFFFFFFF
    return table


def build(case):
    reg = case.reg
    rng = case.rng
    plain = plain_registers(case)
    shadows = {}
    for channel in rng.choice(64, 6, replace=False):
        for word in range(24):
            shadows[case.channel_reg(int(channel), word)] = 0xFFFFFFFF
    read_only = [reg.REG_ID, reg.REG_CAPS, reg.REG_LATE_COUNT, reg.REG_SAMPLE_HI, reg.REG_TMARK_LO,
                 case.cond_reg(1, reg.COND_AGC_SEQ), case.queue_reg(2, reg.Q_DROP_COUNT)]
    unmapped = [0x0018, 0x0054, 0x0134, 0x0440, 0x05F0, 0x1FFC, 0x5000, 0xC000]
    values = {}
    addresses = list(plain) + list(shadows)

    for _ in range(500):
        choice = rng.random()
        addr = addresses[rng.integers(len(addresses))]
        if choice < 0.45:
            data = int(rng.integers(0, 1 << 32))
            partial = addr in plain and rng.random() < 0.3
            strb = int(rng.integers(0, 16)) if partial else 0xF
            if addr in shadows and rng.random() < 0.1:
                # A partial write to a context is refused and changes nothing
                case.we(addr, data, int(rng.integers(1, 15)))
                continue
            old = values.get(addr, 0)
            merged = old
            for byte in range(4):
                if (strb >> byte) & 1:
                    merged = (merged & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
            if addr not in values and strb != 0xF:
                strb = 0xF
                merged = data
            case.w(addr, data, strb if strb != 0xF else None)
            values[addr] = merged & 0xFFFFFFFF
        elif choice < 0.80:
            if addr in values:
                mask = plain.get(addr, shadows.get(addr))
                case.r(addr, values[addr], mask)
        elif choice < 0.90:
            case.we(read_only[rng.integers(len(read_only))], int(rng.integers(0, 1 << 32)))
        else:
            target = unmapped[rng.integers(len(unmapped))]
            if rng.random() < 0.5:
                case.re(target)
            else:
                case.we(target, int(rng.integers(0, 1 << 32)))

    for addr, value in values.items():
        case.r(addr, value, plain.get(addr, shadows.get(addr)))
    case.r(reg.REG_ID, reg.ID_VALUE)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.check("host_log")
