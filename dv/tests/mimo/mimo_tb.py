"""zm_mimo against the clock-level reference."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

from zmdv.sim import params_from_env
from mimo.mimo_ref import MimoModel, ONE

SW = 12


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, count, width):
    out = []
    for i in range(count):
        v = (word >> (i * width)) & ((1 << width) - 1)
        out.append(v - (1 << width) if v >> (width - 1) else v)
    return out


def rand_c(rng, amp):
    return (rng.randint(-amp, amp), rng.randint(-amp, amp))


def rand_mat(rng):
    return [(rng.randint(-ONE, ONE), rng.randint(-ONE // 2, ONE // 2)) for _ in range(4)]


def rand_taps(rng, ntaps):
    rows = []
    for f in range(4):
        row = [rand_c(rng, 3000) if rng.random() < 0.5 else (0, 0) for _ in range(ntaps)]
        if f in (0, 3):
            row[(ntaps - 1) // 2] = (rng.randint(8000, ONE + 6000), rng.randint(-4000, 4000))
        rows.append(row)
    return rows


EXTREME_SAMPLES = (-2048, -2048, 2047, 0, -1)
EXTREME_COEFS = (-32768, -32768, 32767, 32765, 0, 1, -1)


def corner_sets(ntaps):
    """Matrices and taps whose products reach the ends of the exact range.

    With x = y = -2048 - 2048j, hxx[C] = -32768 - 32768j gives an imaginary
    product of exactly 2^27, and hxy[C] = 32765 + 32767j brings the sum to
    8192, which rounds to 1. The rotation matrix with every element at
    -32768 - 32768j gives an imaginary row sum of 2^28.
    """
    c = (ntaps - 1) // 2
    taps = [[(0, 0)] * ntaps for _ in range(4)]
    taps[0][c] = (-32768, -32768)
    taps[1][c] = (32765, 32767)
    taps[2][c] = (32765, 32767)
    taps[3][c] = (-32768, -32768)
    corner_mat = [(-32768, -32768)] * 4
    return taps, corner_mat


def corner_input(rng, t, p, ntaps):
    """Directed corner phases, then random values drawn from the range ends."""
    taps, corner_mat = corner_sets(ntaps)
    inp = {"valid": True, "sb": 0, "shift_req": False, "shift": 0, "pend_taps": ntaps,
           "rot": None, "taps": None, "taps_mark": False, "trk": None}
    if t < 120:
        inp["x"] = [(-2048, -2048)] * (2 * p)
        inp["y"] = [(-2048, -2048)] * (2 * p)
        inp["taps"] = taps if t == 0 else None
        inp["rot"] = corner_mat if t == 60 else None
        inp["trk"] = corner_mat if t == 90 else None
        return inp
    inp["valid"] = rng.random() < 0.8
    inp["x"] = [(rng.choice(EXTREME_SAMPLES), rng.choice(EXTREME_SAMPLES)) for _ in range(2 * p)]
    inp["y"] = [(rng.choice(EXTREME_SAMPLES), rng.choice(EXTREME_SAMPLES)) for _ in range(2 * p)]
    if rng.random() < 0.1:
        inp["taps"] = [[(rng.choice(EXTREME_COEFS), rng.choice(EXTREME_COEFS)) if rng.random() < 0.3 else (0, 0)
                        for _ in range(ntaps)] for _ in range(4)]
    if rng.random() < 0.05:
        inp["rot"] = [(rng.choice(EXTREME_COEFS), rng.choice(EXTREME_COEFS)) for _ in range(4)]
    if rng.random() < 0.05:
        inp["trk"] = [(rng.choice(EXTREME_COEFS), rng.choice(EXTREME_COEFS)) for _ in range(4)]
    return inp


async def run_traffic(dut, seed, clocks, resets=(), corners=False):
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    nadapt = min(p, 16)
    rng = random.Random(seed)
    model = MimoModel(p, ntaps)
    # reset in mid-traffic, with every input busy while reset is low
    dut.rst_n.value = 0
    for _ in range(3):
        for name in ("tr_valid", "sy_shift_req", "ad_taps_load", "ad_taps_mark", "ad_rot_load", "ad_trk_load"):
            getattr(dut, name).value = 1
        dut.tr_sb.value = 1
        dut.sy_shift.value = rng.randrange(p)
        dut.tr_xi.value = rng.getrandbits(2 * p * SW)
        dut.ad_taps_re.value = rng.getrandbits(4 * ntaps * 16)
        dut.ad_rot_re.value = rng.getrandbits(64)
        dut.ad_trk_re.value = rng.getrandbits(64)
        dut.cm_pend_taps.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.mi_valid.value) == 0 and int(dut.mi_reg_valid.value) == 0
    # the first clock after reset carries a beat
    dut.rst_n.value = 1
    pend_taps = ntaps
    checked = marks = tokens = moved = corner_hits = 0
    last_token_clock = -1000
    for t in range(clocks):
        if corners:
            inp = corner_input(rng, t, p, ntaps)
        else:
            valid = t == 0 or rng.random() < 0.75
            amp = 2047 if rng.random() < 0.05 else 600
            xs = [rand_c(rng, amp) for _ in range(2 * p)]
            ys = [rand_c(rng, amp) for _ in range(2 * p)]
            sb = 0
            if valid and t - last_token_clock > 60 and rng.random() < 0.1:
                lane = rng.randrange(p) if rng.random() < 0.8 else model.shift
                sb = 1 | (lane << 2)
                last_token_clock = t
            if valid and rng.random() < 0.05:
                sb |= 2
            inp = {"valid": valid, "x": xs, "y": ys, "sb": sb}
            inp["shift_req"] = rng.random() < 0.03
            inp["shift"] = rng.randrange(p)
            if t - last_token_clock == 30 and rng.random() < 0.5:
                pend_taps = rng.choice([1, 3, 5, ntaps, ntaps - 2, 31, 6])
            inp["pend_taps"] = pend_taps
            inp["rot"] = rand_mat(rng) if rng.random() < 0.02 else None
            inp["taps"] = rand_taps(rng, ntaps) if rng.random() < 0.03 else None
            inp["taps_mark"] = inp["taps"] is not None and rng.random() < 0.5
            inp["trk"] = rand_mat(rng) if rng.random() < 0.02 else None
        valid, xs, ys, sb, pend_taps = inp["valid"], inp["x"], inp["y"], inp["sb"], inp["pend_taps"]
        # drive
        dut.tr_valid.value = int(valid)
        dut.tr_xi.value = pack([v[0] for v in xs], SW)
        dut.tr_xq.value = pack([v[1] for v in xs], SW)
        dut.tr_yi.value = pack([v[0] for v in ys], SW)
        dut.tr_yq.value = pack([v[1] for v in ys], SW)
        dut.tr_sb.value = sb
        dut.sy_shift_req.value = int(inp["shift_req"])
        dut.sy_shift.value = inp["shift"]
        dut.cm_pend_taps.value = pend_taps
        for name in ("rot", "trk"):
            m = inp[name]
            getattr(dut, f"ad_{name}_load").value = int(m is not None)
            if m is not None:
                getattr(dut, f"ad_{name}_re").value = pack([e[0] for e in m], 16)
                getattr(dut, f"ad_{name}_im").value = pack([e[1] for e in m], 16)
        dut.ad_taps_load.value = int(inp["taps"] is not None)
        dut.ad_taps_mark.value = int(inp["taps_mark"])
        if inp["taps"] is not None:
            flat = [e for row in inp["taps"] for e in row]
            dut.ad_taps_re.value = pack([e[0] for e in flat], 16)
            dut.ad_taps_im.value = pack([e[1] for e in flat], 16)
        model.clock(t, inp)
        await ReadOnly()
        exp = model.expected.pop(t, {})
        mi_valid = int(dut.mi_valid.value)
        reg_valid = int(dut.mi_reg_valid.value)
        assert reg_valid == int("reg" in exp), f"clock {t}: mi_reg_valid {reg_valid}"
        if "reg" in exp:
            rx = unpack(int(dut.mi_reg_xi.value), nadapt * ntaps, SW)
            ry = unpack(int(dut.mi_reg_yq.value), nadapt * ntaps, SW)
            for k in range(nadapt):
                for n in range(ntaps):
                    assert rx[k * ntaps + n] == exp["reg"][k][0][n][0], f"clock {t}: regressor x lane {k} tap {n}"
                    assert ry[k * ntaps + n] == exp["reg"][k][1][n][1], f"clock {t}: regressor y lane {k} tap {n}"
        assert mi_valid == int("out" in exp), f"clock {t}: mi_valid {mi_valid}"
        if "out" in exp:
            out, beat = exp["out"]
            got = [unpack(int(getattr(dut, n).value), p, SW) for n in ("mi_xi", "mi_xq", "mi_yi", "mi_yq")]
            for k in range(p):
                want = (out[k][0][0], out[k][0][1], out[k][1][0], out[k][1][1])
                seen = (got[0][k], got[1][k], got[2][k], got[3][k])
                assert seen == want, f"clock {t} beat {beat['n']} lane {k}: {seen} expected {want}"
                corner_hits += corners and beat["t"] < 60 and want[1] == 1
            tag = int(dut.mi_tag.value)
            want_tag = int(beat["tok"]) | int(beat["slip"]) << 1 | int(beat["mark"]) << 2 | int(beat["moved"]) << 6
            assert tag == want_tag, f"clock {t} beat {beat['n']}: tag {tag:#x} expected {want_tag:#x}"
            assert int(dut.mi_shift.value) == beat["shift"], f"clock {t}: mi_shift"
            checked += 1
            marks += beat["mark"]
            tokens += beat["tok"]
            moved += beat["moved"]
        await FallingEdge(dut.clk)
    dut._log.info(f"seed {seed}: {checked} output beats matched, {tokens} tokens ({moved} moved), {marks} marks, "
                  f"{corner_hits} lanes on the rounded 2^27 product")
    if corners:
        assert checked > clocks // 2 and corner_hits > 0
    else:
        assert checked > clocks // 2 and tokens > 3 and marks > 3


@cocotb.test()
async def random_traffic(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for seed in range(int(os.environ.get("ZM_MIMO_SEEDS", "2"))):
        await run_traffic(dut, seed, int(os.environ.get("ZM_MIMO_CLOCKS", "1500")))


@cocotb.test()
async def extreme_values(dut):
    """Samples and coefficients at the ends of their ranges, where every product must stay exact."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await run_traffic(dut, 7, 600, corners=True)


@cocotb.test()
async def alignment_offsets(dut):
    """Identity equalizer on a ramp: lane 0 after each shift is the symbol at sample 2P(N - D) + 2s."""
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    c = (ntaps - 1) // 2
    d = (4 * p - 4 + c) // (2 * p)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("tr_valid", "tr_sb", "sy_shift_req", "sy_shift", "ad_taps_load", "ad_taps_mark",
                 "ad_rot_load", "ad_trk_load"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = ntaps
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    beat = 0
    formed = []
    seen = 0
    for t in range(40 * p + 60):
        shift = (t // 40) % p
        dut.sy_shift_req.value = int(t % 40 == 0)
        dut.sy_shift.value = shift
        dut.tr_valid.value = 1
        ramp = [(2 * p * beat + i) % 1024 for i in range(2 * p)]
        dut.tr_xi.value = pack(ramp, SW)
        dut.tr_xq.value = pack([-v for v in ramp], SW)
        dut.tr_yi.value = pack([v // 2 for v in ramp], SW)
        dut.tr_yq.value = 0
        formed.append(beat)
        beat += 1
        await ReadOnly()
        if int(dut.mi_valid.value):
            n = formed[t - 18]
            s = int(dut.mi_shift.value)
            xi = unpack(int(dut.mi_xi.value), p, SW)
            xq = unpack(int(dut.mi_xq.value), p, SW)
            yi = unpack(int(dut.mi_yi.value), p, SW)
            for k in range(p):
                sample = 2 * p * (n - d) + 2 * s + 2 * k
                want = sample % 1024 if sample >= 0 else 0
                assert (xi[k], xq[k], yi[k]) == (want, -want, want // 2), \
                    f"beat {n} shift {s} lane {k}: {(xi[k], xq[k], yi[k])}, expected sample {sample}"
            seen += 1
        await FallingEdge(dut.clk)
    dut._log.info(f"{seen} beats frame aligned over shifts 0 to {p - 1}")
