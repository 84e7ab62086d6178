"""Signal generator: C/N0 scaling against the textbook coherent prompt SNR."""

import math

import numpy as np

from jndmodel import codes, context, defs, engine, siggen
from jndmodel.codes import CodeMemory
from jndmodel.cond import CondSamples

RATE = 10.23e6 / siggen.SAMPLE_RATE


def test_prompt_snr_matches_cn0_times_t():
    code = codes.e5b_like(0x123, 0x2345, code_len=1023)
    epochs = 150
    count = 5625 * (epochs + 2) + 200
    signal = siggen.Signal([siggen.Component(code)], chip_rate=RATE, chip0=0.0, cn0=50.0)
    values = siggen.render([signal], count, noise_sigma=2.0, seed=9)
    fe, _ = siggen.fe_input(values)
    samples = CondSamples.from_fe([fe] * 4, count + defs.FE_DELAY)
    words = context.make_words(code, code_rate=siggen.code_rate_word(RATE), start_sample=defs.FE_DELAY)
    result = engine.ChannelSim(0, samples, CodeMemory()).run(count + defs.FE_DELAY, [engine.Command(-100, "START", words)])
    prompts = np.array([d.acc[6] for d in result.dumps], dtype=float)
    assert len(prompts) >= epochs
    snr = prompts[:, 0].mean() ** 2 / prompts[:, 1].var()
    # The in-phase power over the noise of one arm is 2 C/N0 T, since each arm carries half of N0.
    expected = 2 * 10 ** (50.0 / 10) * 1023 / 10.23e6
    assert abs(10 * math.log10(snr / expected)) < 1.0


def test_quantizer_rounds_and_clips():
    i, q = siggen.quantize(np.array([0.49 + 7.6j, -0.5 - 9.0j, 2.5 + 0j]))
    assert i.tolist() == [0, 0, 3] and q.tolist() == [7, -8, 0]


def test_rate_words():
    assert siggen.code_rate_word(1.0) == 1 << 30
    assert siggen.carrier_rate_word(siggen.SAMPLE_RATE / 4) == 1 << 46
