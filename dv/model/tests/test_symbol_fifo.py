from jndmodel.meas import SYMBOL_FIFO_RECORDS, SYMBOL_PUSH_SAMPLES, SymbolFifo


def symbols(first, count, spacing, channels=5):
    return [{"sample": first + spacing * k, "channel": k % channels} for k in range(count)]


def test_stopped_queue_keeps_a_full_fifo_and_drops_the_rest():
    stream = symbols(1000, 80, 140)
    fifo = SymbolFifo.replay(stream, [(100, True), (200, False), (20000, True)])
    assert [s["sample"] for s in fifo.dropped] == [1000 + 140 * k for k in range(SYMBOL_FIFO_RECORDS, 80)]
    assert not fifo.ambiguous
    assert fifo.count_at(1000 + 140 * 70 + SYMBOL_PUSH_SAMPLES + 2) == 7
    assert fifo.count_at(1000 + 140 * 70 + 10) is None


def test_enabled_queue_drops_nothing():
    fifo = SymbolFifo.replay(symbols(1000, 200, 50), [(100, True)])
    assert fifo.dropped == []


def test_restart_frees_the_fifo():
    restart = 1000 + 140 * 70 + 110
    fifo = SymbolFifo.replay(symbols(1000, 100, 140), [(100, True), (200, False), (restart, True)])
    assert len(fifo.dropped) == 70 - SYMBOL_FIFO_RECORDS + 1
    assert all(s["sample"] < restart for s in fifo.dropped)


def test_close_symbols_at_the_fill_point_are_ambiguous():
    stream = symbols(1000, 70, 140)
    stream[SYMBOL_FIFO_RECORDS]["sample"] = stream[SYMBOL_FIFO_RECORDS - 1]["sample"] + 20
    fifo = SymbolFifo.replay(stream, [(100, True), (200, False)])
    assert fifo.ambiguous


def test_full_ring_waits_and_the_fifo_fills_behind_it():
    # 15 records fit a 256-byte ring, 64 more wait, the rest are dropped until READ_IDX frees space
    stream = symbols(1000, 90, 140)
    free = 1000 + 140 * 85 + 30
    fifo = SymbolFifo.replay(stream, [(100, True)], size=256, read_writes=[(50, 0), (free, 240)])
    assert [s["sample"] for s in fifo.dropped] == [1000 + 140 * k for k in range(15 + SYMBOL_FIFO_RECORDS, 86)]
    assert not fifo.ambiguous
