#!/usr/bin/env python3
"""Engine bench cases where host accesses to one channel meet a held command of another."""

import sys

import engine_bench
from engine_bench import RATE_ONE, Case, cfg_word, context, defs, lfsr_code


def case_write_during_hold():
    """Shadow writes to other channels land while a command of channel 0 is held.

    The tb issues each access only after the previous one is answered, so the
    writes queued on the command's sample go out in the cycles right after the
    command is decided, while it waits for its apply sample. Only channel 0 has
    a command pending, so none of these writes may be refused.
    """
    case = Case("write_during_hold", 1600, 23)
    case.noise()
    code = lfsr_code(0x0ACE, 0x0BDF, 40)
    case.write(20, 0, context(code, cfg=cfg_word(0), code_rate=RATE_ONE, start_sample=300))

    # A held COMMIT, RESTART or STOP of channel 0 must not mark other channels pending
    case.command(100, 0, "START")
    for sample, op in ((400, "COMMIT"), (700, "RESTART"), (1000, "STOP")):
        case.command(sample, 0, op)
        for word in range(defs.CTX_RESTART_LAST + 1):
            case.write_word(sample, 1 + (word + sample) % 7, word, sample + word)

    case.epoch_every(200, 150)
    return case


engine_bench.CASES["write_during_hold"] = case_write_during_hold

if __name__ == "__main__":
    sys.exit(engine_bench.main())
