"""The lag rule of the acquisition replay for a request whose peak is flat over many lags."""

import numpy as np

from jndmodel import acq, acqrun, defs, regs


def flat_case(seen_lag):
    cfg = (defs.ACQ_LOG2N_MIN << defs.ACFG_LOG2N_LSB) | (1 << defs.ACFG_SEGMENTS_LSB)
    request = acq.Request({regs.ACQ_CFG: cfg, regs.ACQ_RATE: 1 << 31, regs.ACQ_CELLS: 1 | (1 << 16)})
    # a triangle over the lags, as a code of two chips gives
    half = request.size // 2
    distance = np.abs(np.arange(half) - 700)
    surface = (1e6 * (1 - distance / 1024.0) ** 2)[None, :]
    result = acq.search(surface, request)
    pushed = acqrun.Pushed(0, request, 10, 1)
    pushed.result = result
    expected = acq.expected_record(request, 0, defs.ACQ_NOT_FOUND, 12, result=result)
    expected.fields["lag"] = seen_lag
    pushed.record = acq.pack_record(expected)
    run = acqrun.AcqReplay([], None, None, [], 0, flat_peaks={0})
    run.surfaces = {0: surface}
    return run, pushed, result


def test_a_lag_on_the_flat_peak_is_taken():
    run, pushed, result = flat_case(712)
    assert result.lag == 700 and result.lag_margin_db < 0.1
    assert run._flat_lag(pushed) == []


def test_a_lag_off_the_peak_is_reported():
    run, pushed, _ = flat_case(700 + 80)
    assert any("from the model's flat peak" in text for text in run._flat_lag(pushed))
