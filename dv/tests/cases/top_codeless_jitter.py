"""Phase jitter of the codeless PLL against sigma_phi = (sigma_d / G_d) * sqrt(2 * B_eq * T_c).

"Codeless Processing of BOC Modulated Signals", section III-B. Conditions: a BOC component with
four subcarrier half periods per chip and a random code at half the aiding chip rate (0.0909 chips
per sample), 1.5 against noise of sigma 2 per rail before 4-bit quantization (about 0.28 signal to
noise per sample), on a carrier of 431 kHz; integrations of one 52-chip aiding epoch (T_c = 286
samples, 5.1 us); the second-order PLL of top_codeless_pullin (0.3 of the error per update in
phase, 0.005 in rate) and the SLL open; 400 updates after 20 to settle. The aiding channel's loop
gains are 0, so its carrier is exact and the monitor's carrier error is the PLL's alone. The
reduced build with one engine keeps the run short.

The truth is the monitored carrier of the stimulus. The check rebuilds the monitor's carrier phase
on every sample from the records (PHI on n_end, the PLL rate and the step from eP16), so the
measured phase error of each integration is the mean of truth minus PHI over its samples, modulo
half a cycle. sigma_d is the spread of eP16 less that error (G_d = 1 for eP16 in cycles), and
2*B_eq*T_c is the summed squared response of the mean phase error to one unit of discriminator
noise, for the loop as built with its update MON_UPDATE_DELAY samples after the integration end.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (MonitoredComponent, Satellite, carrier_rate_word, code_rate_word, exact_doppler,  # noqa: E402
                    load_localparams, plain_secondary, E5B_CHIP_RATE, SAMPLE_RATE)
from top_e5b_track import fast_lock_profile  # noqa: E402
from top_codeless_pullin import PLL_K1, PLL_K2  # noqa: E402

SAMPLES = 122900
CODE_LEN = 52
AID = 3
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0004_0000
DOPPLER = 431000.0
PHASE = 0.7
MONITOR_PHASE = -0.9
SETTLE = 20
UPDATES = 400
TOLERANCE = 0.15
UPDATE_DELAY = load_localparams("jnd_defs.vh").MON_UPDATE_DELAY


def satellite():
    sat = Satellite(1, (0x0321, 0x1ABC), (0x0F20, 0x2222), CODE_LEN, exact_doppler(DOPPLER), 140, phase=PHASE)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def build(case):
    reg = case.reg
    case.build("default", engines=1)
    case.noise(SAMPLES + 64)
    sat = satellite()
    sat.render(case)
    MonitoredComponent(sat, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=MONITOR_PHASE)],
                       seed=14).render(case)
    sec = plain_secondary(case)
    case.profile(0, [0] * 8 + fast_lock_profile()[8:])
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start, frac, phase = sat.aligned_start(450)
    case.start_channel(AID, sat.words(case, start, frac, phase, sec))
    case.monitor(aid=AID, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=round((MONITOR_PHASE / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32),
                 spacing=round(2 ** 32 / 80), subcarrier=4, pll_k1=PLL_K1, pll_k2=PLL_K2, ctrl=0x0103)
    case.wait(SAMPLES - 100)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))

    case.check("host_log")
    case.check("case", module="top_codeless_jitter", function="check_jitter", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("model")


def gain(word):
    k = word & 0xFFFF
    k -= (k & 0x8000) << 1
    return k * 2.0 ** ((word >> 16) & 31)


def noise_bandwidth(k1, k2, length, delay=UPDATE_DELAY, updates=3000):
    """2*B_eq*T_c: summed squared mean phase error after a unit discriminator impulse. k1 is the phase
    step and k2 the rate change (cycles per sample) per cycle of discriminator output."""
    error, rate, pending, total = 0.0, 0.0, None, 0.0
    index = np.arange(length)
    for update in range(updates):
        if pending is None:
            samples = error - index * rate
            new_rate = rate
        else:
            step, new_rate = pending
            samples = np.where(index < delay, error - index * rate,
                               error - delay * rate - step - (index - delay) * new_rate)
        end = samples[-1] - new_rate
        mean = samples.mean()
        if update:
            total += mean ** 2
        output = mean + (1.0 if update == 0 else 0.0)
        pending = (k1 * output, new_rate + k2 * output)
        error, rate = end, new_rate
    return total


def check_jitter(directory, check, harness):
    records = harness.monitor_records(directory, check["ring_base"], check["ring_size"])
    if len(records) < SETTLE + UPDATES + 2:
        raise harness.Failure(f"{len(records)} monitor records, expected at least {SETTLE + UPDATES + 2}")
    sat = satellite()
    rate = carrier_rate_word(DOPPLER)
    step_gain, rate_gain = gain(PLL_K1), gain(PLL_K2)
    errors, outputs = [], []
    for index in range(1, SETTLE + UPDATES + 1):
        before, record = records[index - 1], records[index]
        # rebuild PHI over the integration that ends on record: the rate in force until the update of
        # `before` applies, then that update's step and rate
        old_rate = records[index - 2]["pll_rate"] if index >= 2 and not before["first"] else 0
        step = int(round(before["e_p16"] * step_gain))
        count = record["n_end"] - before["n_end"]
        offsets = np.arange(count)
        early = offsets < UPDATE_DELAY
        phi = np.where(early, before["phi_end"] + offsets * (rate + old_rate),
                       before["phi_end"] + UPDATE_DELAY * (rate + old_rate) + step
                       + (offsets - UPDATE_DELAY) * (rate + before["pll_rate"]))
        end = (before["phi_end"] + UPDATE_DELAY * (rate + old_rate) + step
               + (count - UPDATE_DELAY) * (rate + before["pll_rate"])) % (1 << 48)
        if end != record["phi_end"]:
            raise harness.Failure(f"PHI on {record['n_end']} is {record['phi_end']:#x}, but the rates and step of "
                                  f"the records give {end:#x}")
        samples = before["n_end"] + offsets
        truth = sat.doppler * samples / SAMPLE_RATE + (PHASE + MONITOR_PHASE) / (2 * math.pi)
        errors.append(float(np.mean((truth - (phi % (1 << 48)) / 2 ** 48 + 0.25) % 0.5 - 0.25)))
        outputs.append(record["e_p16"] / 65536)
    errors = np.array(errors[SETTLE:])
    outputs = np.array(outputs[SETTLE:])
    length = (records[SETTLE + UPDATES]["n_end"] - records[SETTLE]["n_end"]) / UPDATES
    bandwidth = noise_bandwidth(step_gain / 2 ** 32, rate_gain / 2 ** 32, int(round(length)))
    sigma_phi = float(np.std(errors))
    sigma_d = float(np.std(outputs - errors))
    bound = sigma_d * math.sqrt(bandwidth)
    ratio = sigma_phi / bound
    print(f"FIGURE codeless_pll_jitter_ratio {ratio:.3f} (sigma_phi {sigma_phi:.5f} cycle, sigma_d {sigma_d:.5f} "
          f"cycle, 2*B_eq*T_c {bandwidth:.4f}, B_eq {bandwidth / (2 * length / SAMPLE_RATE):.0f} Hz, "
          f"{UPDATES} updates of {length:.1f} samples)")
    if abs(ratio - 1) > TOLERANCE:
        raise harness.Failure(f"codeless PLL jitter is {ratio:.3f} times the linear bound, outside 1 +- {TOLERANCE}")
    return (f"codeless PLL jitter {sigma_phi:.5f} cycle against the bound {bound:.5f} (ratio {ratio:.3f}), mean "
            f"error {errors.mean():+.4f} cycle")
