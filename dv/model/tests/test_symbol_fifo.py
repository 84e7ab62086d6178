from jndmodel.meas import RECORD_PUSH_SAMPLES, SYMBOL_FIFO_RECORDS, SYMBOL_PUSH_SAMPLES, SymbolFifo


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


def test_monitor_record_needs_room_for_all_its_entries():
    # After 20 symbols a record finds 44 free places and takes 26 of them, so symbols drop sooner.
    # After 45 it finds 19, is dropped whole, and the symbols after it still find room.
    stream = symbols(1000, 50, 140)
    end = 1000 + 140 * 19 + 60
    fifo = SymbolFifo.replay(stream, [(100, True), (200, False)], records=[end])
    assert fifo.dropped_records == [] and fifo.records_waiting == [end]
    assert [s["sample"] for s in fifo.dropped] == [1000 + 140 * k for k in range(SYMBOL_FIFO_RECORDS - 26, 50)]
    later = 1000 + 140 * 45 + 60
    fifo = SymbolFifo.replay(stream, [(100, True), (200, False)], records=[later])
    assert fifo.dropped_records == [later] and not fifo.records_waiting
    assert fifo.dropped == []
    assert fifo.count_at(later + RECORD_PUSH_SAMPLES + 2) == 1
    assert fifo.records_count_at(later + 10) is None


def test_record_at_the_edge_of_room_is_ambiguous():
    stream = symbols(1000, 50, 140)
    # 38 symbols held leave exactly 26 places, and the next symbol may come first
    end = 1000 + 140 * 38 - 20
    fifo = SymbolFifo.replay(stream, [(100, True), (200, False)], records=[end])
    assert any(entry["channel"] is None for entry, _ in fifo.ambiguous)


def test_enabled_queue_writes_records_at_once():
    fifo = SymbolFifo.replay(symbols(1000, 100, 50), [(100, True)], records=[1500, 3000, 4500])
    assert fifo.dropped_records == [] and fifo.dropped == [] and not fifo.ambiguous
