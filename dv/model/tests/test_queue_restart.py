"""A queue disabled in mid-record finishes it in the old ring, and an enable before the stop acts at the stop."""

from jndmodel import queues, regs
from jndmodel.meas import Burst, SymbolFifo
from jndmodel.top import Access, HostState

OLD_BASE, NEW_BASE, SIZE = 0x1000, 0x8000, 0x400
RECORD = 64
Q = 0


def burst(addr, aw, b, resp=0):
    return Burst(addr, resp, [aw] * 4, aw_cycle=aw, b_cycle=b)


def host(writes):
    """HostState after writes of (cycle, register offset, value), and the accesses."""
    state = HostState()
    accesses = []
    for line, (cycle, offset, value) in enumerate(writes, 1):
        access = Access("W", regs.queue(Q, offset), value, "OKAY", cycle, cycle // 8, 0xF, line)
        state.apply(access)
        accesses.append(access)
    return state.queues[Q], accesses


def setup(*later):
    return host([(2, regs.Q_RING_BASE, OLD_BASE), (4, regs.Q_RING_SIZE, SIZE), (10, regs.Q_CTRL, 1),
                 # disabled in the middle of record 1, then a new ring and an enable before the stop
                 (105, regs.Q_CTRL, 0), (110, regs.Q_RING_BASE, NEW_BASE), (112, regs.Q_READ_IDX, 0x80),
                 (120, regs.Q_CTRL, 1)] + list(later))


# Records 0 and 1 in the old ring, the second half of record 1 issued after the enable
OLD_BURSTS = [burst(OLD_BASE, 20, 60), burst(OLD_BASE + 0x20, 30, 70), burst(OLD_BASE + 0x40, 100, 140),
              burst(OLD_BASE + 0x60, 130, 170)]


def records(config, bursts):
    rings = config.rings(RECORD)
    taken = [rings.push(b) for b in bursts]
    return rings, taken, [offset for offset, _ in rings.records]


def test_the_record_in_progress_goes_to_the_old_ring_and_the_enable_acts_at_the_stop():
    config, accesses = setup()
    new = [burst(NEW_BASE + 0x80, 200, 240), burst(NEW_BASE + 0xA0, 210, 250)]
    rings, taken, offsets = records(config, OLD_BURSTS + new)
    assert taken == [0, 0, 0, 0, 1, 1] and offsets == [0, 0x40, 0x80]
    assert rings.problems == [] and rings.ambiguous == []

    # WRITE_IDX follows the old ring, is unknown from the enable to the stop, then starts at READ_IDX
    track = queues.QueueTrack.replay(Q, config, OLD_BURSTS + new, accesses, RECORD)
    assert track.problems == []
    assert track.at(87)[3] == 0x40
    assert track.at(150) is None
    assert track.at(200)[3] == 0x80
    assert track.at(300)[3] == 0xC0


def test_the_start_takes_the_read_idx_in_force_at_the_stop():
    config, _ = setup((150, regs.Q_READ_IDX, 0x100))
    rings, _, offsets = records(config, OLD_BURSTS + [burst(NEW_BASE + 0x100, 200, 240),
                                                      burst(NEW_BASE + 0x120, 210, 250)])
    assert offsets == [0, 0x40, 0x100] and rings.problems == []
    # an offset that READ_IDX never held around the stop is reported
    rings, _, _ = records(config, OLD_BURSTS + [burst(NEW_BASE + 0x40, 200, 240)])
    assert rings.problems


def test_a_second_disable_before_the_stop_cancels_the_enable():
    config, accesses = setup((125, regs.Q_CTRL, 0))
    rings, taken, offsets = records(config, OLD_BURSTS + [burst(NEW_BASE + 0x80, 200, 240)])
    assert taken == [0, 0, 0, 0, None] and offsets == [0, 0x40]
    # the disable lies before the last burst of the record in progress, so the stop comes later
    assert rings.ambiguous == []
    track = queues.QueueTrack.replay(Q, config, OLD_BURSTS, accesses, RECORD)
    assert track.at(300)[3] == 0x80


def test_an_enable_after_the_stop_starts_at_once():
    config, accesses = host([(2, regs.Q_RING_BASE, OLD_BASE), (4, regs.Q_RING_SIZE, SIZE), (10, regs.Q_CTRL, 1),
                             (105, regs.Q_CTRL, 0), (180, regs.Q_READ_IDX, 0x40), (190, regs.Q_CTRL, 1),
                             (195, regs.Q_READ_IDX, 0x200)])
    bursts = OLD_BURSTS + [burst(OLD_BASE + 0x40, 200, 240), burst(OLD_BASE + 0x60, 210, 250)]
    rings, taken, offsets = records(config, bursts)
    assert taken == [0, 0, 0, 0, 1, 1] and offsets == [0, 0x40, 0x40] and rings.problems == []
    track = queues.QueueTrack.replay(Q, config, bursts, accesses, RECORD)
    assert track.at(220)[3] == 0x40 and track.at(300)[3] == 0x80


def test_symbols_wait_for_a_start_that_waits_for_the_stop():
    # a symbol pushed between the enable and the stop waits in the FIFO and goes out at the start
    symbols = [{"sample": 500, "channel": 3}]
    early = SymbolFifo.replay(symbols, [(100, True), (400, False), (480, True)], size=0x400,
                              starts=[(100, 0x400, None), (600, 0x400, 0x80)])
    assert [s["sample"] for s in early.waiting] == [] and early.dropped == []
    held = SymbolFifo.replay(symbols, [(100, True), (400, False), (480, True)], size=0x400,
                             starts=[(100, 0x400, None)])
    assert [s["sample"] for s in held.waiting] == [500]
