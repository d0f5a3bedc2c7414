"""Shared fixed-point helpers and framing of the models against independent references."""

import math

import numpy as np
import pytest

from zmdv import framing
from zmdv.model import frame, fxp


def test_lfsr_recurrence():
    for seed in (fxp.SEED_X, fxp.SEED_Y, 1, 0x7FFFFF):
        bits = frame.lfsr_bits(seed)
        first = [(seed >> (22 - k)) & 1 for k in range(23)]
        expected = list(first)
        while len(expected) < bits.size:
            n = len(expected)
            expected.append(expected[n - 23] ^ expected[n - 18])
        print(f"seed {seed:06x}: {bits.size} bits checked against b[n] = b[n-23] ^ b[n-18]")
        assert np.array_equal(bits, expected)


def test_lfsr_matches_testbench_framing():
    for seed in (fxp.SEED_X, fxp.SEED_Y):
        assert np.array_equal(frame.lfsr_bits(seed), framing.lfsr_bits(seed, frame.LFSR_BITS))


def test_lfsr_step_matches_bits():
    state = fxp.SEED_X
    after = frame.lfsr_step(state, 40)
    assert np.array_equal(frame.lfsr_bits(after, 20), frame.lfsr_bits(state, 60)[40:])


def test_cmul_exact():
    rng = np.random.default_rng(5)
    for shift, out_w in ((14, 12), (11, 12), (14, 16)):
        a = rng.integers(-2048, 2048, (2, 2000))
        b = rng.integers(-32768, 32768, (2, 2000))
        pr, pi = fxp.cmul(a[0], a[1], b[0], b[1], shift, out_w)
        for k in range(0, 2000, 7):
            ar, ai, br, bi = (int(v) for v in (a[0, k], a[1, k], b[0, k], b[1, k]))
            for got, exact in ((pr[k], ar * br - ai * bi), (pi[k], ar * bi + ai * br)):
                value = (exact + (1 << (shift - 1))) // (1 << shift)
                value = max(-(1 << (out_w - 1)), min((1 << (out_w - 1)) - 1, value))
                assert got == value
    print("cmul: rounding and saturation match Python integers")


def test_sincos_table():
    cos, sin = fxp.SIN_COS
    angle = 2 * math.pi * np.arange(1024) / 1024
    assert np.max(np.abs(cos - 2047 * np.cos(angle))) <= 0.5
    assert np.max(np.abs(sin - 2047 * np.sin(angle))) <= 0.5
    # no entry sits on a rounding boundary, so a quarter-wave table gives the same values
    frac = (2047 * np.abs(np.sin(angle))) % 1
    assert np.min(np.abs(frac - 0.5)) > 1e-6
    assert np.array_equal(sin[1:256], sin[511:256:-1])
    assert np.array_equal(sin[512:], -sin[:512])


def test_recip():
    values = np.array([0, 1, 2, 3, 255, 65536, 65537, 1 << 20, (1 << 24) - 1, 16384])
    got = fxp.recip(values, 28, 16)
    for value, quotient in zip(values, got):
        expected = 65535 if value == 0 else min(65535, (1 << 28) // int(value))
        assert quotient == expected


@pytest.mark.parametrize("width", [6, 8, 12, 16])
def test_pack_roundtrip(width):
    rng = np.random.default_rng(width)
    values = rng.integers(-(1 << (width - 1)), 1 << (width - 1), 37)
    word = fxp.pack(values, width)
    assert np.array_equal(fxp.unpack(word, 37, width), values)
    lane = 5
    assert fxp.sfield(word, lane * width, width) == values[lane]


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_frame_tags(p):
    signs, is_ref = frame.reference_signs(fxp.SEED_X)
    bits_i, bits_q = framing.reference_bits(fxp.SEED_X)
    assert np.array_equal(signs[is_ref][:, 0], bits_i)
    assert np.array_equal(signs[is_ref][:, 1], bits_q)
    trn = plt = 0
    for beat in range(fxp.SF_LEN // p):
        tag = frame.frame_tag(p, 3, beat, fxp.SEED_X, fxp.SEED_Y)
        again = frame.Tag.decode(tag.encode(p), p)
        assert again == tag
        trn += tag.trn
        plt += tag.plt
        if tag.plt:
            assert frame.symbol_kind(beat * p) == "plt"
            assert tag.ref_x == signs[beat * p, 0] | (signs[beat * p, 1] << 1)
        if tag.trn:
            lane = p - 1
            assert (tag.ref_x >> (2 * lane)) & 3 == signs[beat * p + lane, 0] | (signs[beat * p + lane, 1] << 1)
    print(f"P={p}: {trn} training beats, {plt} pilot beats")
    assert trn == 64 // p
    assert plt == 255


def test_llr_packing():
    p = 8
    llr = np.arange(2 * p * 4).reshape(2, p, 4) % 63 - 31
    word = frame.pack_llr(llr)
    assert fxp.sfield(word, frame.llr_index(p, 1, 3, 2), fxp.LLR_W) == llr[1, 3, 2]
    assert np.array_equal(frame.unpack_llr(word, p), llr)
