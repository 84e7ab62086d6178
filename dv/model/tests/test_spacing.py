"""Spacing rule of pilot dumps (interface specification, Loop updates) against a direct count."""

import numpy as np
import pytest

from jndmodel import codes, context, defs, engine
from jndmodel.codes import CodeMemory
from jndmodel.cond import CondSamples
from jndmodel.records import Update

PULL_IN, PHASE_LOCK, SYNC, LOCKED = 0, 1, 2, 3
START = 100
ONE_CHIP = 1 << 30


def noise(count, seed):
    rng = np.random.default_rng(seed)
    return CondSamples(rng.integers(-8, 8, (4, count)), rng.integers(-8, 8, (4, count)),
                       np.zeros((4, count), dtype=bool))


def words_for(length, start=START, warm=0, cfg=0, sec_len=1):
    code = codes.e5b_like(0x0123, 0x0321, code_len=length, sec_len=sec_len)
    return context.make_words(code, cfg=cfg, code_rate=ONE_CHIP, start_sample=start, warm=warm)


class ScriptedLoop:
    """Stands in for the loop: the update of the k-th pilot dump (from 1) carries ladder[k - 1]."""

    def __init__(self, ladder):
        self.ladder = list(ladder)
        self.pilot_dumps = 0

    def __call__(self, dump):
        if not dump.pilot_done:
            return None, None
        state = self.ladder[min(self.pilot_dumps, len(self.ladder) - 1)]
        self.pilot_dumps += 1
        return Update(dump.channel, dump.gen, dump.carr_rate, dump.code_rate, status=state), None


def breaks(gap, ladder_in_force):
    return gap < 100 or (gap < 2560 and ladder_in_force == PHASE_LOCK)


@pytest.mark.parametrize("length", [99, 100, 105, 1023, 2559, 2560])
@pytest.mark.parametrize("ladder", [
    [PHASE_LOCK],
    [SYNC],
    [PULL_IN],
    [LOCKED],
    [PULL_IN, PULL_IN, PHASE_LOCK, PHASE_LOCK, SYNC, SYNC, LOCKED],
])
def test_pilot_dumps_one_code_period_apart(length, ladder):
    dumps = 6
    end = START + length * dumps + 1
    sim = engine.ChannelSim(0, noise(end, length), CodeMemory())
    result = sim.run(end, [engine.Command(0, "START", words_for(length))], loop=ScriptedLoop(ladder))
    samples = [d.sample for d in result.dumps]
    assert samples == [START + length * k for k in range(1, dumps + 1)]

    # the update of dump k applies 84 samples later, so it is in force on dump k + 1
    expected = []
    for k in range(2, dumps + 1):
        in_force = ladder[min(k - 2, len(ladder) - 1)]
        if breaks(length, in_force):
            expected.append(START + length * k)
    assert result.spacing_samples == expected


@pytest.mark.parametrize("apply_offset, counted", [(0, True), (1, False)])
def test_update_applied_on_the_dump_sample_is_in_force(apply_offset, counted):
    length = 1000
    second = START + 2 * length
    end = second + 10
    apply_at = second + apply_offset
    update = engine.UpdateEvent(apply_at - defs.UPDATE_DELAY, Update(0, 1, 0, ONE_CHIP, status=PHASE_LOCK))
    sim = engine.ChannelSim(0, noise(end, 3), CodeMemory())
    result = sim.run(end, [engine.Command(0, "START", words_for(length))], [update])
    assert [d.sample for d in result.dumps] == [START + length, second]
    assert result.spacing_samples == ([second] if counted else [])


def test_first_pilot_dump_after_start_and_restart_apply_never_counts():
    length = 105
    end = 4000
    words = words_for(length, warm=context.warm_word(ladder=PHASE_LOCK))
    restart_command = 600
    # the restart applies at the first pilot dump after the command
    restart_dump = START + length * (-(-(restart_command + 1 - START) // length))
    commands = [engine.Command(0, "START", words), engine.Command(restart_command, "RESTART", words),
                engine.Command(2000, "STOP"),
                engine.Command(2100, "START", words_for(length, start=2300, warm=context.warm_word(ladder=PHASE_LOCK)))]
    sim = engine.ChannelSim(0, noise(end, 4), CodeMemory())
    result = sim.run(end, commands, loop=ScriptedLoop([PHASE_LOCK]))
    pilot = [d for d in result.dumps if d.pilot_done]
    firsts = [d.sample for d in pilot if d.first]
    assert firsts == [START + length, restart_dump + length, 2300 + length]

    # the dump of the restart apply counts with the status in force. Its update has the old
    # generation and is dropped, so the status stays 0 until the update of the first dump applies.
    expected = []
    previous = None
    for dump in pilot:
        status = 0 if previous in (None, restart_dump) else PHASE_LOCK
        if not dump.first and previous is not None and breaks(dump.sample - previous, status):
            expected.append(dump.sample)
        previous = dump.sample
    assert result.stale == 1
    assert restart_dump in expected
    assert restart_dump + length not in expected
    assert restart_dump + 2 * length in expected
    assert 2300 + length not in expected and 2300 + 2 * length in expected
    assert result.spacing_samples == expected


def test_data_only_dumps_are_not_pilot_dumps():
    length = 105
    pilot_len = 3
    cfg = (pilot_len << defs.CFG_PILOT_LEN_LSB) | (1 << defs.CFG_DATA_LEN_LSB)
    words = words_for(length, warm=context.warm_word(ladder=PHASE_LOCK, long=1), cfg=cfg, sec_len=2 * pilot_len)
    end = START + length * 12 + 1
    sim = engine.ChannelSim(0, noise(end, 5), CodeMemory())
    result = sim.run(end, [engine.Command(0, "START", words)], loop=ScriptedLoop([PHASE_LOCK]))
    assert sum(1 for d in result.dumps if not d.pilot_done) == 8
    pilot = [d.sample for d in result.dumps if d.pilot_done]
    assert pilot == [START + length * pilot_len * k for k in range(1, 5)]
    assert result.spacing_samples == pilot[1:]
