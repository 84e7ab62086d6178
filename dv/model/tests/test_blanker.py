"""DME pulse pairs and the floating-point blanker used as the SNR reference."""

import math

import numpy as np

from jndmodel import blanker, codes, context, engine, siggen
from jndmodel.codes import CodeMemory
from jndmodel.cond import CondSamples

RATE = 10.23e6 / siggen.SAMPLE_RATE


def test_pulse_pairs_have_the_asked_duty_and_spacing():
    count = 2_000_000
    pulses = blanker.dme_pairs(count, peak_power=100.0, duty=0.03, seed=3)
    above = np.abs(pulses) >= 0.5 * 10.0
    assert abs(above.mean() - 0.03) < 0.006
    # only overlapping pairs rise above the single-pulse peak
    assert (np.abs(pulses) > 10.01).mean() < 0.002
    assert np.abs(pulses).max() > 9.9


def prompts(values, blank, code):
    fe_i, fe_q = siggen.quantize(values)
    count = len(values)
    samples = CondSamples(np.tile(2 * fe_i, (4, 1)), np.tile(2 * fe_q, (4, 1)), np.tile(blank, (4, 1)))
    words = context.make_words(code, code_rate=siggen.code_rate_word(RATE), start_sample=0)
    result = engine.ChannelSim(0, samples, CodeMemory()).run(count, [engine.Command(-100, "START", words)])
    return [complex(*d.acc[6]) for d in result.dumps]


def test_blanking_restores_the_prompt_snr():
    code = codes.e5b_like(0x321, 0x0F0, code_len=1023)
    count = 562_500
    signal = siggen.Signal([siggen.Component(code)], chip_rate=RATE, cn0=52.0)
    clean = siggen.render([signal], count, noise_sigma=2.0, seed=4)
    noise_power = 2 * 2.0 ** 2
    pulses = blanker.dme_pairs(count, peak_power=100 * noise_power, duty=0.03, seed=5, offset_hz=1.3e6)
    hit = clean + pulses
    flags = blanker.blank_float(hit, threshold=8.0, noise_power=noise_power, pre=20, post=20)
    reference = blanker.prompt_snr_db(prompts(clean, np.zeros(count, bool), code))
    blanked = blanker.prompt_snr_db(prompts(hit, flags, code))
    unblanked = blanker.prompt_snr_db(prompts(hit, np.zeros(count, bool), code))
    expected_loss = -10 * math.log10(1 - flags.mean())
    assert abs(blanked - (reference - expected_loss)) < 0.5
    assert unblanked < blanked - 1.0
