"""Unit checks of zm_foe: exact derotation after a coarse load, and the loop."""

import cmath
import os
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, ReadOnly

from zmdv import boundary

P = int(os.environ.get("ZM_PARAMS", "P=8").split("=")[1].split(",")[0])
SEED_X = 0x5D2C47
SEED_Y = 0x1B6E93
BEATS_SF = 16384 // P
B = 64 // P
TAG_W = 36 + 4 * P


def lfsr_bits(seed, n):
    state = seed
    out = []
    for _ in range(n):
        msb = (state >> 22) & 1
        out.append(msb)
        state = ((state << 1) & 0x7FFFFF) | (msb ^ ((state >> 17) & 1))
    return out


BITS_X = lfsr_bits(SEED_X, 638)
BITS_Y = lfsr_bits(SEED_Y, 638)


def sincos(k):
    k %= 1024
    return (math.floor(2047 * math.cos(2 * math.pi * k / 1024) + 0.5),
            math.floor(2047 * math.sin(2 * math.pi * k / 1024) + 0.5))


def sat12(v):
    return max(-2048, min(2047, v))


def cmul(ar, ai, br, bi):
    return (sat12((ar * br - ai * bi + 1024) >> 11), sat12((ar * bi + ai * br + 1024) >> 11))


def pack(values, width=12):
    word = 0
    for lane, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (width * lane)
    return word


def unpack(word, width=12, count=P):
    out = []
    for lane in range(count):
        v = (word >> (width * lane)) & ((1 << width) - 1)
        out.append(v - (1 << width) if v >> (width - 1) else v)
    return out


def tag_of(beat, sf=0):
    trn = beat < B
    plt = (not trn) and beat % B == 0
    tag = (int(trn) << 3) | (int(plt) << 4) | (int(beat == 0) << 5) | (sf << 8) | (beat << 24)
    refx = refy = 0
    if trn:
        for k in range(P):
            m = beat * P + k
            refx |= (BITS_X[2 * m] | (BITS_X[2 * m + 1] << 1)) << (2 * k)
            refy |= (BITS_Y[2 * m] | (BITS_Y[2 * m + 1] << 1)) << (2 * k)
    elif plt:
        p = beat // B - 1
        refx = BITS_X[128 + 2 * p] | (BITS_X[129 + 2 * p] << 1)
        refy = BITS_Y[128 + 2 * p] | (BITS_Y[129 + 2 * p] << 1)
    tag |= refx << 36
    tag |= refy << (36 + 2 * P)
    return tag


def symbol_of(bits, m):
    return complex(724 if bits[2 * m] == 0 else -724, 724 if bits[2 * m + 1] == 0 else -724)


def check_against_model(dut, probe, label=""):
    """Compare every recorded clock with the bit-exact model and return the summary."""
    mismatch, summary = boundary.check("foe", probe.records, P)
    dut._log.info("%sfoe against its model: %s, %s", label, mismatch or "match", summary)
    assert mismatch is None, str(mismatch)
    return summary


async def reset(dut, state):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for name in ("sy_valid", "sy_xi", "sy_xq", "sy_yi", "sy_yq", "sy_tag", "sy_corr_valid",
                 "sy_corr_re", "sy_corr_im", "seq_clear"):
        getattr(dut, name).value = 0
    dut.cm_pend_foe_gain.value = 0x0C06
    dut.cfg_foe_ctrl.value = 0x0020_4001
    dut.seq_state.value = state
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def exact_derotation(dut):
    """Beats after a coarse load are derotated exactly as specified."""
    await reset(dut, 3)
    rng = random.Random(5)
    turn = 0.1
    await FallingEdge(dut.clk)
    dut.sy_corr_re.value = int(4000 * math.cos(2 * math.pi * turn)) & 0xFFFFFFFF
    dut.sy_corr_im.value = int(4000 * math.sin(2 * math.pi * turn)) & 0xFFFFFFFF
    dut.sy_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.sy_corr_valid.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    freq = dut.fo_freq.value.to_signed()
    dut._log.info("coarse word %d (%.5f turn)", freq, freq / 2**24)
    assert abs(freq / 2**24 - turn) < 2**-12
    assert dut.fo_coarse_done.value == 1

    base = 0
    sent = []
    got = []
    for beat in range(40):
        valid = rng.random() < 0.7
        xs = [(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(P)]
        ys = [(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(P)]
        dut.sy_valid.value = int(valid)
        dut.sy_xi.value = pack([v[0] for v in xs])
        dut.sy_xq.value = pack([v[1] for v in xs])
        dut.sy_yi.value = pack([v[0] for v in ys])
        dut.sy_yq.value = pack([v[1] for v in ys])
        dut.sy_tag.value = (beat + 5) << 24
        if valid:
            expect = []
            for lane in range(P):
                phase = (base + lane * freq) % (1 << 24)
                index = ((phase + (1 << 13)) >> 14) % 1024
                c, s = sincos(index)
                expect.append((cmul(xs[lane][0], xs[lane][1], c, -s), cmul(ys[lane][0], ys[lane][1], c, -s)))
            sent.append(expect)
            base = (base + P * freq) % (1 << 24)
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.fo_valid.value == 1:
            got.append((unpack(int(dut.fo_xi.value)), unpack(int(dut.fo_xq.value)),
                        unpack(int(dut.fo_yi.value)), unpack(int(dut.fo_yq.value))))
        await FallingEdge(dut.clk)
    dut.sy_valid.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.fo_valid.value == 1:
            got.append((unpack(int(dut.fo_xi.value)), unpack(int(dut.fo_xq.value)),
                        unpack(int(dut.fo_yi.value)), unpack(int(dut.fo_yq.value))))
    assert len(got) == len(sent), f"{len(got)} beats out, {len(sent)} in"
    for number, (expect, beat) in enumerate(zip(sent, got)):
        for lane in range(P):
            want = (expect[lane][0][0], expect[lane][0][1], expect[lane][1][0], expect[lane][1][1])
            have = (beat[0][lane], beat[1][lane], beat[2][lane], beat[3][lane])
            assert want == have, f"beat {number} lane {lane}: {have} != {want}"
    dut._log.info("%d beats derotated exactly", len(sent))


async def run_channel(dut, offsets, superframes, coarse_error, rng, token=False, y_turn=0.0, noise=40,
                      lock_trace=None, silent=False, corrupt=()):
    """Drive framed beats with a given offset per superframe, Y turned by y_turn; return the word after each.

    With silent set, every training symbol but the first is zero and noiseless.
    The trainings of the superframes in corrupt carry random symbols except
    in lane P-1.
    """
    await FallingEdge(dut.clk)
    start = offsets[0] + coarse_error
    dut.sy_corr_re.value = int(4000 * math.cos(2 * math.pi * start)) & 0xFFFFFFFF
    dut.sy_corr_im.value = int(4000 * math.sin(2 * math.pi * start)) & 0xFFFFFFFF
    dut.sy_corr_valid.value = 1
    await FallingEdge(dut.clk)
    dut.sy_corr_valid.value = 0
    for _ in range(10):
        await FallingEdge(dut.clk)
    dut.seq_state.value = 4
    words = []
    phase = 0.3
    for sf in range(superframes):
        turn = offsets[sf]
        for beat in range(BEATS_SF):
            tag = tag_of(beat, sf)
            if token and sf == 0 and beat == 0:
                tag |= 1
            xs, ys = [], []
            for lane in range(P):
                m = beat * P + lane
                if beat < B and sf in corrupt and lane != P - 1:
                    sx = complex(rng.choice((-724, 724)), rng.choice((-724, 724)))
                    sy = complex(rng.choice((-724, 724)), rng.choice((-724, 724)))
                elif beat < B:
                    sx, sy = symbol_of(BITS_X, m), symbol_of(BITS_Y, m)
                elif beat % B == 0 and lane == 0:
                    p = beat // B - 1
                    sx, sy = symbol_of(BITS_X, 64 + p), symbol_of(BITS_Y, 64 + p)
                    sx = complex(724 if BITS_X[128 + 2 * p] == 0 else -724, 724 if BITS_X[129 + 2 * p] == 0 else -724)
                    sy = complex(724 if BITS_Y[128 + 2 * p] == 0 else -724, 724 if BITS_Y[129 + 2 * p] == 0 else -724)
                else:
                    sx = complex(rng.choice((-724, 724)), rng.choice((-724, 724)))
                    sy = complex(rng.choice((-724, 724)), rng.choice((-724, 724)))
                rot = cmath.exp(2j * math.pi * phase)
                phase = (phase + turn) % 1.0
                nx = complex(rng.gauss(0, noise), rng.gauss(0, noise))
                ny = complex(rng.gauss(0, noise), rng.gauss(0, noise))
                if silent and beat < B:
                    nx = ny = 0
                    if m > 0:
                        sx = sy = 0
                xs.append(sx * rot + nx)
                ys.append(sy * rot * cmath.exp(2j * math.pi * y_turn) + ny)
            dut.sy_valid.value = 1
            dut.sy_xi.value = pack([int(round(v.real)) for v in xs])
            dut.sy_xq.value = pack([int(round(v.imag)) for v in xs])
            dut.sy_yi.value = pack([int(round(v.real)) for v in ys])
            dut.sy_yq.value = pack([int(round(v.imag)) for v in ys])
            dut.sy_tag.value = tag
            await FallingEdge(dut.clk)
            if lock_trace is not None:
                lock_trace.append(int(dut.fo_lock.value))
            if beat == BEATS_SF // 2:
                words.append((dut.fo_freq.value.to_signed() / 2**24, int(dut.fo_lock.value)))
        dut._log.info("superframe %d offset %+.4f: word %+.5f lock %d", sf, turn, *words[-1])
    dut.sy_valid.value = 0
    return words


@cocotb.test()
async def edge_and_sign_change(dut):
    """The word follows +0.24 Rs, then -0.24 Rs after a sign change."""
    await reset(dut, 3)
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(7)
    words = await run_channel(dut, [0.24, 0.24, -0.24, -0.24], 4, 0.004, rng)
    probe.stop()

    # compare every clock with the bit-exact model, across trainings and pilots
    summary = check_against_model(dut, probe)
    assert summary["freq"] > 4, "too few frequency updates compared"
    assert abs(words[1][0] - 0.24) < 2e-4, words
    assert words[1][1] == 1
    assert abs(words[3][0] + 0.24) < 2e-4, words
    assert words[3][1] == 1


@cocotb.test()
async def corrupted_trainings_leave_the_word(dut):
    """Trainings with random symbols give no update, so a locked loop keeps its word on the pilots."""
    await reset(dut, 3)
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(29)
    trace = []
    words = await run_channel(dut, [0.05] * 4, 4, 0.0005, rng, lock_trace=trace, corrupt=(1, 2, 3))
    probe.stop()
    check_against_model(dut, probe)
    for sf in range(1, 4):
        assert abs(words[sf][0] - 0.05) < 1e-4, f"word moved after corrupted training {sf}: {words}"
    assert all(trace[BEATS_SF:]), f"fo_lock dropped during the corrupted trainings: {words}"
    dut._log.info("word held at %+.6f Rs through three corrupted trainings", words[3][0])


@cocotb.test()
async def lock_on_steady_phase(dut):
    """With the smallest loop gains the carrier phase stays, so the pilot error is large but steady, and the unit locks."""
    await reset(dut, 3)
    dut.cm_pend_foe_gain.value = 0x1F1F
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(11)
    words = await run_channel(dut, [0.01, 0.01], 2, 0.0, rng, token=True)
    probe.stop()
    check_against_model(dut, probe)
    assert words[1][1] == 1, f"no lock on a steady pilot error: {words}"


async def lock_with_turned_y(dut, y_turn, seed):
    await reset(dut, 3)
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(seed)
    words = await run_channel(dut, [0.05, 0.05], 2, 0.0005, rng, y_turn=y_turn)
    probe.stop()
    check_against_model(dut, probe, f"Y at {y_turn:.2f} turn: ")
    assert words[1][1] == 1, f"no lock with Y at {y_turn} turn from X: {words}"


@cocotb.test()
async def lock_with_opposite_polarizations(dut):
    """Y half a turn from X, as after a row exchange: the Y pilot is turned towards X and the loop locks."""
    await lock_with_turned_y(dut, 0.5, 13)


@cocotb.test()
async def lock_with_y_near_a_quarter(dut):
    """Y 0.3 turn from X: the Y pilot is turned by the nearest quarter and the loop locks."""
    await lock_with_turned_y(dut, 0.3, 17)

@cocotb.test()
async def lock_holds_through_noisy_pilots(dut):
    """At 13 dB a few pilot errors per superframe pass the threshold; once set, the lock stays."""
    await reset(dut, 3)
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(19)
    trace = []
    words = await run_channel(dut, [0.05, 0.05, 0.05], 3, 0.0005, rng, noise=160, lock_trace=trace)
    probe.stop()
    check_against_model(dut, probe)
    first = trace.index(1) if 1 in trace else None
    assert first is not None and first < BEATS_SF, f"no lock in the first superframe: {words}"
    drops = sum(1 for a, b in zip(trace[first:], trace[first + 1:]) if a and not b)
    dut._log.info("locked at beat %d, %d drops in the %d beats after it", first, drops, len(trace) - first)
    assert drops == 0, f"fo_lock dropped {drops} times after locking"


@cocotb.test()
async def aid_pulls_in_without_trainings(dut):
    """With the trainings off, the frequency aid pulls in a coarse error of 2e-3 Rs within one superframe."""
    await reset(dut, 3)
    dut.cfg_foe_ctrl.value = 0x0020_4000
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(23)
    trace = []
    words = await run_channel(dut, [0.05, 0.05], 2, 0.002, rng, lock_trace=trace)
    probe.stop()
    summary = check_against_model(dut, probe)
    assert summary["freq"] > 20, "too few frequency updates compared"
    first = trace.index(1) if 1 in trace else None
    dut._log.info("P=%d: locked at beat %s of %d per superframe", P, first, BEATS_SF)
    assert first is not None and first < BEATS_SF, f"no lock in the first superframe: {words}"
    assert abs(words[1][0] - 0.05) < 1e-4, words


@cocotb.test()
async def first_training_symbol_unpaired(dut):
    """The lag-1 sum starts at training symbol 1: trainings silent after their first symbol, against the model."""
    await reset(dut, 3)
    probe = boundary.Probe(dut, ["foe"], P).start()
    rng = random.Random(13)
    await run_channel(dut, [0.002] * 3, 3, 0.0, rng, silent=True)
    probe.stop()

    # both sums are zero here, so a first symbol paired with anything shows in the word
    summary = check_against_model(dut, probe)
    assert summary["freq"] > 3, "too few frequency updates compared"


async def one_beat_passes_through(dut, rng):
    """Drive one beat now and check it leaves with zero phase."""
    xs = [(rng.randint(-2048, 2047), rng.randint(-2048, 2047)) for _ in range(P)]
    dut.sy_valid.value = 1
    dut.sy_xi.value = pack([v[0] for v in xs])
    dut.sy_xq.value = pack([v[1] for v in xs])
    dut.sy_tag.value = 0
    await FallingEdge(dut.clk)
    dut.sy_valid.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.fo_valid.value == 1:
            got_i = unpack(int(dut.fo_xi.value))
            got_q = unpack(int(dut.fo_xq.value))
            for lane in range(P):
                assert (got_i[lane], got_q[lane]) == cmul(xs[lane][0], xs[lane][1], 2047, 0), lane
            return
    assert False, "beat did not leave"


@cocotb.test()
async def reset_mid_loop(dut):
    """Reset while the loop runs returns the word to zero; a beat in the first clock after passes."""
    await reset(dut, 3)
    rng = random.Random(8)
    task = cocotb.start_soon(run_channel(dut, [0.05], 1, 0.002, rng))
    for _ in range(600):
        await FallingEdge(dut.clk)
    assert dut.fo_coarse_done.value == 1
    task.cancel()
    dut.rst_n.value = 0
    dut.sy_valid.value = 0
    await FallingEdge(dut.clk)
    for name in ("fo_valid", "fo_coarse_done", "fo_lock"):
        assert int(getattr(dut, name).value) == 0, name
    assert int(dut.fo_freq.value) == 0
    dut.rst_n.value = 1
    await one_beat_passes_through(dut, rng)
    dut._log.info("beat in the first clock after reset left with zero phase")


@cocotb.test()
async def clear_mid_loop(dut):
    """seq_clear drops the estimate like a reset."""
    await reset(dut, 3)
    rng = random.Random(9)
    task = cocotb.start_soon(run_channel(dut, [-0.1], 1, 0.002, rng))
    for _ in range(600):
        await FallingEdge(dut.clk)
    task.cancel()
    dut.sy_valid.value = 0
    dut.seq_clear.value = 1
    await FallingEdge(dut.clk)
    dut.seq_clear.value = 0
    for _ in range(12):
        await FallingEdge(dut.clk)
    assert int(dut.fo_coarse_done.value) == 0
    assert int(dut.fo_freq.value) == 0
    await one_beat_passes_through(dut, rng)
