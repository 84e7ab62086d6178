"""A read of a handoff template word that was never written answers OKAY with 0.

The specification keeps the templates as storage without reset, but a word reads 0 until it is
written after reset. The read must answer OKAY with 0 and the address moving on, and a word written
afterwards must read back.
"""

SAMPLES = 300


def build(case):
    reg = case.reg
    tpl_addr = reg.ACQ_WINDOW + reg.ACQ_TPL_ADDR
    tpl_data = reg.ACQ_WINDOW + reg.ACQ_TPL_DATA
    case.w(tpl_addr, 5)
    case.r(tpl_data, 0)
    case.r(tpl_addr, 6)
    case.w(tpl_addr, 5)
    case.w(tpl_data, 0x1234_5678)
    case.w(tpl_addr, 5)
    case.r(tpl_data, 0x1234_5678)
    case.check("host_log")
