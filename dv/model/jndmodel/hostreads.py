"""Expected values of the host's register reads, where the model can give them without timing doubt."""

from . import codeless, defs, regs

ID_VALUE = regs.ID_VALUE
VERSION_VALUE = regs.VERSION_VALUE
FE_DELAY_VALUE = ((defs.FE_DELAY << regs.FED_FE_DELAY_LSB) | (defs.UPDATE_DELAY << regs.FED_UPDATE_DELAY_LSB)
                  | (defs.START_LEAD << regs.FED_START_LEAD_LSB))


def readback_masks():
    """RW registers whose value is what was written, with the bits that read back."""
    masks = {regs.REG_SCRATCH: 0xFFFFFFFF, regs.REG_INT_ENABLE: regs.INT_MASK, regs.REG_EPOCH_START_LO: 0xFFFFFFFF,
             regs.REG_EPOCH_START_HI: 0xFFFFFFFF, regs.REG_EPOCH_PERIOD: 0xFFFFFFFF, regs.REG_EPOCH_CTRL: 1,
             regs.REG_PPS_PERIOD: 0xFFFFFFFF, regs.REG_PPS_WIDTH: 0xFFFFFFFF, regs.REG_PPS_CTRL: 1,
             regs.REG_LOOP_DBG_ADDR: regs.LOOP_DBG_ADDR_MASK}
    for k in range(defs.MAX_INPUTS):
        masks[regs.cond(k, regs.COND_CTRL)] = regs.COND_CTRL_MASK
        masks[regs.cond(k, regs.COND_NCO_RATE)] = 0xFFFFFFFF
        masks[regs.cond(k, regs.COND_HIST_ADDR)] = (1 << regs.HIST_ADDR_W) - 1
        blanker = regs.BLANKER_WINDOW + regs.BLANK_STRIDE * k
        masks[blanker + regs.BLANK_CTRL] = regs.BLANK_CTRL_MASK
        masks[blanker + regs.BLANK_THRESHOLD] = regs.BLANK_THRESHOLD_MASK
        masks[blanker + regs.BLANK_GUARD] = regs.BLANK_GUARD_MASK
        notch = regs.NOTCH_WINDOW + regs.NOTCH_STRIDE * k
        masks[notch + regs.NOTCH0_CTRL] = regs.NOTCH_CTRL_MASK
        masks[notch + regs.NOTCH1_CTRL] = regs.NOTCH_CTRL_MASK
    for q in range(defs.NUM_QUEUES):
        masks[regs.queue(q, regs.Q_RING_BASE)] = 0xFFFFFFF8
        masks[regs.queue(q, regs.Q_RING_SIZE)] = 0xFFFFFFFF
        masks[regs.queue(q, regs.Q_READ_IDX)] = 0xFFFFFFFF
        masks[regs.queue(q, regs.Q_CTRL)] = 1 << regs.QCTRL_ENABLE
    for profile in range(defs.NUM_PROFILES):
        for word in range(regs.PROF_WORDS):
            masks[regs.profile_word(profile, word)] = 0xFFFFFFFF
    for offset, mask in codeless.MASKS.items():
        masks[regs.CODELESS_WINDOW + offset] = mask
    return masks


MASKS = readback_masks()


class ReadModel:
    """Follows the accepted writes in log order and predicts the reads that depend on them alone."""

    def __init__(self, num_inputs=defs.MAX_INPUTS):
        self.num_inputs = num_inputs
        self.values = {}
        self.mcode_addr = 0
        self.scode_addr = 0

    def write(self, access, merged_shadow=None):
        addr = access.addr
        if access.resp != "OKAY":
            return
        if addr in MASKS:
            old = self.values.get(addr, 0)
            mask = 0
            for byte in range(4):
                if access.strb >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            self.values[addr] = (old & ~mask & 0xFFFFFFFF) | (access.data & mask)
        elif addr == regs.REG_MCODE_ADDR:
            self.mcode_addr = access.data & (defs.MCODE_DEPTH - 1)
        elif addr == regs.REG_MCODE_DATA_LO:
            self.mcode_addr = (self.mcode_addr + 1) % defs.MCODE_DEPTH
        elif addr == regs.REG_SCODE_ADDR:
            self.scode_addr = access.data & (defs.SCODE_DEPTH - 1)
        elif addr == regs.REG_SCODE_DATA_LO:
            self.scode_addr = (self.scode_addr + 1) % defs.SCODE_DEPTH

    def read(self, access):
        """A read of a code RAM window's high half moves its address on."""
        if access.addr == regs.REG_MCODE_DATA_HI:
            self.mcode_addr = (self.mcode_addr + 1) % defs.MCODE_DEPTH
        elif access.addr == regs.REG_SCODE_DATA_HI:
            self.scode_addr = (self.scode_addr + 1) % defs.SCODE_DEPTH

    def expect(self, access, shadow):
        """(expected, mask) of a read, or None when the model does not predict it here."""
        addr = access.addr
        if addr == regs.REG_ID:
            return ID_VALUE, 0xFFFFFFFF
        if addr == regs.REG_VERSION:
            return VERSION_VALUE, 0xFFFFFFFF
        if addr == regs.REG_FE_DELAY:
            return FE_DELAY_VALUE, 0xFFFFFFFF
        if addr == regs.REG_CAPS:
            # the build's inputs; the other fields are left to the cases that know the build
            return self.num_inputs << regs.CAPS_INPUTS_LSB, 0xF << regs.CAPS_INPUTS_LSB
        if addr in MASKS:
            return self.values.get(addr, 0) & MASKS[addr], MASKS[addr]
        if addr == regs.REG_MCODE_ADDR:
            return self.mcode_addr, defs.MCODE_DEPTH - 1
        if addr == regs.REG_SCODE_ADDR:
            return self.scode_addr, defs.SCODE_DEPTH - 1
        if regs.CH_BASE <= addr < regs.CH_WINDOW_END:
            ch = (addr - regs.CH_BASE) // regs.CH_STRIDE
            word = (addr - regs.CH_BASE) % regs.CH_STRIDE // 4
            if word <= defs.CTX_RESTART_LAST and shadow[ch][word] is not None:
                return shadow[ch][word], 0xFFFFFFFF
        return None
