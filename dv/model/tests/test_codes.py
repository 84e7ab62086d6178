"""Code generation against textbook properties of LFSR and Gold sequences."""

import galois
import numpy as np
import pytest

from jndmodel import codes
from jndmodel.codes import CodeDef, CodeMemory, lfsr_bits, lfsr_code, memory_code, secondary_code

GF2 = galois.GF(2)


def poly(degree_exponents):
    degree, exponents = degree_exponents
    coefficients = [0] * (degree + 1)
    coefficients[0] = 1
    for exponent in exponents:
        coefficients[degree - exponent] = 1
    return galois.Poly(coefficients, field=GF2)


def test_taps_example_from_interface():
    assert codes.taps_of(codes.E5B_POLY_1) == (14, 0x2811)


@pytest.mark.parametrize("pair", [codes.E5B_POLY_1, codes.E5B_POLY_2])
def test_e5b_polynomials_are_primitive_and_registers_have_full_period(pair):
    assert poly(pair).is_primitive()
    stages, taps = codes.taps_of(pair)
    bits = lfsr_bits(taps, 1, stages, 2 * 16383 + 20)
    assert np.array_equal(bits[:16383 + 20], bits[16383:2 * 16383 + 20])
    assert bits[:16383].sum() == 8192


def test_register_output_obeys_its_recurrence():
    stages, taps = codes.taps_of(codes.E5B_POLY_2)
    u = lfsr_bits(taps, 0x1234, stages, 500).astype(int)
    for i in range(500 - stages):
        expected = 0
        for k in range(stages):
            expected ^= ((taps >> k) & 1) & u[i + k]
        assert u[i + stages] == expected


def test_init_bits_are_the_first_chips():
    code = codes.e5b_like(0x2A5B, 0x1C3D, code_len=100)
    u_a = lfsr_bits(code.a_taps, code.a_init, 14, 14)
    assert [int(b) for b in u_a] == [(0x2A5B >> k) & 1 for k in range(14)]


def test_berlekamp_massey_recovers_the_e5b_pair():
    code = codes.e5b_like(0x0F0F, 0x3A51, code_len=10230)
    chips = lfsr_code(code)
    assert len(chips) == 10230
    recurrence = galois.berlekamp_massey(GF2(chips[:200].astype(int)))
    assert recurrence.degree == 28
    factors, _ = recurrence.factors()
    product = poly(codes.E5B_POLY_1) * poly(codes.E5B_POLY_2)
    reversed_product = galois.Poly(product.coeffs[::-1], field=GF2)
    assert recurrence in (product, reversed_product)
    names = sorted(str(f) for f in factors)
    wanted = sorted(str(p) for p in (poly(codes.E5B_POLY_1), poly(codes.E5B_POLY_2)))
    wanted_rev = sorted(str(galois.Poly(p.coeffs[::-1], field=GF2))
                        for p in (poly(codes.E5B_POLY_1), poly(codes.E5B_POLY_2)))
    assert names in (wanted, wanted_rev)


def test_truncation_restarts_both_registers():
    code = codes.e5b_like(0x0F0F, 0x3A51, code_len=10230)
    gold = lfsr_bits(code.a_taps, code.a_init, 14, 10230) ^ lfsr_bits(code.b_taps, code.b_init, 14, 10230)
    assert np.array_equal(lfsr_code(code), gold)


def test_a_short_reloads_register_a_only():
    base = codes.e5b_like(0x155, 0x2AA, code_len=3000)
    short = CodeDef(**{**base.__dict__, "a_short": 1000})
    reg_a = lfsr_bits(base.a_taps, base.a_init, 14, 1000)
    reg_b = lfsr_bits(base.b_taps, base.b_init, 14, 3000)
    assert np.array_equal(lfsr_code(short), np.tile(reg_a, 3) ^ reg_b)


def test_zero_stages_act_as_25():
    assert np.array_equal(lfsr_bits(0x1000009, 5, 0, 300), lfsr_bits(0x1000009, 5, 25, 300))


def test_single_register_code_with_a_zero_partner():
    code = CodeDef(code_len=1023, a_taps=0b1001, a_init=1, a_stages=4, b_stages=1, b_init=0, b_taps=0)
    chips = lfsr_code(code)
    assert np.array_equal(chips[:15], chips[15:30])


def test_memory_code_bit_order_and_word_wrap():
    memory = CodeMemory()
    rng = np.random.default_rng(5)
    chips = rng.integers(0, 2, 200)
    memory.set_memory_code(4094, chips)
    code = CodeDef(code_len=200, a_taps=4094, memory=True)
    assert np.array_equal(memory_code(code, memory.mcode), chips)
    assert memory.mcode[4094] & 1 == chips[0]
    assert (memory.mcode[0] >> 0) & 1 == chips[128]
    # word 1022 is inside the RAM now, so nothing lands there
    assert memory.mcode[1024] == 0 and memory.mcode[1022] == 0


def test_secondary_code_chip_order():
    memory = CodeMemory()
    memory.scode[6] = 0b1011
    memory.scode[7] = 1 << 63
    code = CodeDef(code_len=10, sec_entry=3, sec_len=0)
    sec = secondary_code(code, memory.scode)
    assert len(sec) == 128
    assert list(sec[:5]) == [1, 1, 0, 1, 0]
    assert sec[127] == 1 and sec[126] == 0


@pytest.mark.parametrize("pair", [codes.E5A_POLY_1, codes.E5A_POLY_2, codes.L5_POLY_A, codes.L5_POLY_B])
def test_other_polynomials_are_primitive(pair):
    assert poly(pair).is_primitive()


def test_l5_like_register_a_restarts_every_8190_chips():
    code = codes.l5_like(0x0ABC)
    chips = lfsr_code(code)
    reg_b = lfsr_bits(code.b_taps, code.b_init, 13, 10230)
    reg_a = chips ^ reg_b
    assert np.array_equal(reg_a[:10230 - 8190], reg_a[8190:])
    assert not np.array_equal(reg_a[:100], reg_a[8191:8291])
