"""adapt model: window, pushes, row operations, the singularity detector, the loop rules and the start taps."""

from fractions import Fraction

import numpy as np
import pytest

from model_drive import run
from zmdv import float_rx, framing
from zmdv.model import adapt, fxp
from zmdv.model.frame import Tag

NTAPS = 15


def idle(**extra):
    rec = {"mi_valid": 0, "mi_tag": 0, "cm_pend_taps": NTAPS, "cfg_ctrl": 0, "cfg_adapt_ctrl": 0x20,
           "seq_clear": 0, "seq_reseed": 0, "sy_swap_req": 0, "ad_win_req": 0, "ad_win_we": 0,
           "ad_win_addr": 0, "ad_win_wdata": 0}
    rec.update(extra)
    return rec


def window_access(records, write, index, data=0, hold=2):
    for k in range(hold):
        records.append(idle(ad_win_req=1, ad_win_we=write, ad_win_addr=index, ad_win_wdata=data))
    records.append(idle())


def word(re, im):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


def test_write_push_and_timing():
    records = []
    rng = np.random.default_rng(1)
    taps = rng.integers(-9000, 9000, (2, 4, NTAPS))
    for f in range(4):
        for n in range(NTAPS):
            window_access(records, 1, f * 32 + n, word(int(taps[0, f, n]), int(taps[1, f, n])))
    window_access(records, 0, 2 * 32 + 3)
    window_access(records, 0, 15)        # n = NTAPS is refused
    window_access(records, 1, 300, 5)    # not a listed word
    push_clock = len(records)
    window_access(records, 1, adapt.WORD_PUSH, adapt.PUSH_TAPS | adapt.PUSH_ROT)
    records += [idle() for _ in range(20)]
    model = run(adapt.AdaptModel(8, NTAPS), records)
    answers = model.expect["window"]
    assert all(a["err"] == 0 for a in answers[: 4 * NTAPS])
    assert answers[4 * NTAPS]["rdata"] == word(int(taps[0, 2, 3]), int(taps[1, 2, 3]))
    assert [a["err"] for a in answers[4 * NTAPS + 1: 4 * NTAPS + 3]] == [1, 1]
    loads = model.expect["taps"]
    assert len(loads) == 1 and loads[0]["clock"] == push_clock + adapt.TAPS_DELAY
    assert np.array_equal(loads[0]["taps_re"], taps[0].reshape(-1))
    assert model.expect["rot"][0]["clock"] == push_clock + adapt.ROT_DELAY
    assert not model.expect["trk"]


def test_reseed_and_swap():
    rng = np.random.default_rng(2)
    records = []
    taps = rng.integers(-9000, 9000, (2, 4, NTAPS))
    taps[1, 0, 0] = -32768
    for f in range(4):
        for n in range(NTAPS):
            window_access(records, 1, f * 32 + n, word(int(taps[0, f, n]), int(taps[1, f, n])))
    records.append(idle(seq_reseed=1))
    records += [idle() for _ in range(20)]
    records.append(idle(sy_swap_req=1))
    records += [idle() for _ in range(20)]
    model = run(adapt.AdaptModel(8, NTAPS), records)
    reseed, swap = model.expect["taps"]
    re = reseed["taps_re"].reshape(4, NTAPS)
    im = reseed["taps_im"].reshape(4, NTAPS)
    h = taps[0] + 1j * taps[1]
    assert np.array_equal(re[3] + 1j * im[3], np.conj(h[0][::-1]).real + 1j * np.clip(-h[0][::-1].imag, -32768, 32767))
    assert np.array_equal(re[2], -h[1][::-1].real) and np.array_equal(im[2], h[1][::-1].imag)
    assert reseed["mark"] == 1 and reseed["reseed"] == 1 and swap["reseed"] == 0
    sre = swap["taps_re"].reshape(4, NTAPS)
    assert np.array_equal(sre[[2, 3, 0, 1]], re)
    assert len(model.expect["trk"]) == 2


def test_singularity_detector():
    model = adapt.AdaptModel(8, NTAPS)
    assert model.detector() == 256
    records = [idle(cfg_ctrl=2, ad_win_req=1, ad_win_we=1, ad_win_addr=3 * 32 + 7), idle(cfg_ctrl=2)]
    run(model, records)
    assert model.expect["window"][0]["err"] == 1, "writes are refused while the adaptation owns the taps"
    # zeroing the centre tap of hyy makes the response singular
    owner_free = adapt.AdaptModel(8, NTAPS)
    records = []
    window_access(records, 1, 3 * 32 + 7, 0)
    records += [idle(cfg_ctrl=2) for _ in range(12)]
    run(owner_free, records)
    assert len(owner_free.expect["singular"]) == 1


# update rules against float arithmetic

RNG_SEED = 4401


def qpsk(rng, count):
    return (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) / np.sqrt(2)


def to_fixed(values, one=1024, width=12):
    limit = (1 << (width - 1)) - 1
    re = np.clip(np.rint(np.real(values) * one), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.rint(np.imag(values) * one), -limit - 1, limit).astype(np.int64)
    return re, im


def test_blind_error_matches_float():
    rng = np.random.default_rng(RNG_SEED)
    y = (rng.standard_normal(4000) + 1j * rng.standard_normal(4000)) * 0.8
    yi, yq = to_fixed(y)
    yf = (yi + 1j * yq) / 1024
    cases = [(adapt.MODE_CMA, adapt.QPSK, np.full(yf.size, 1.0)),
             (adapt.MODE_CMA, adapt.QAM16, np.full(yf.size, 1.32))]
    rings = np.array([0.2, 1.0, 1.8])
    cases.append((adapt.MODE_RDE, adapt.QAM16, rings[np.argmin(np.abs(np.abs(yf[:, None]) ** 2 - rings), axis=1)]))
    for mode, fmt, radius in cases:
        ei, eq, dq = adapt.blind_error(yi, yq, mode, fmt)
        expected = yf * (radius - np.abs(yf) ** 2)
        # away from the 12-bit error and 16-bit dq limits
        inside = (np.abs(expected.real) < 1.9) & (np.abs(radius - np.abs(yf) ** 2) < 1.99)
        error = np.abs(ei / 1024 - expected.real)[inside].max()
        print(f"blind error mode {mode} format {fmt}: largest deviation {error * 1024:.2f} LSB")
        assert error < 3.0 / 1024
        assert np.all((ei >= -2048) & (ei <= 2047)) and np.all(dq <= 32767)
    # a symbol on the unit circle has no CMA error in QPSK
    ei, eq, _ = adapt.blind_error(np.array([724]), np.array([724]), adapt.MODE_CMA, adapt.QPSK)
    assert abs(int(ei[0])) <= 1 and abs(int(eq[0])) <= 1


def test_modes_follow_the_sequencer():
    for p in (8, 16):
        assert adapt.modes(adapt.SEQ_WAIT, adapt.QAM16, p) == (adapt.MODE_NONE, adapt.MODE_NONE)
        assert adapt.modes(adapt.SEQ_FRAME, adapt.QAM16, p) == (adapt.MODE_CMA, adapt.MODE_CMA)
        assert adapt.modes(adapt.SEQ_FOE, adapt.QAM16, p) == (adapt.MODE_RDE, adapt.MODE_RDE)
        assert adapt.modes(adapt.SEQ_LOCKED, adapt.QAM16, p) == (adapt.MODE_DD, adapt.MODE_RDE)
    assert adapt.modes(adapt.SEQ_CPR, adapt.QAM16, 8) == (adapt.MODE_RDE, adapt.MODE_RDE)
    assert adapt.modes(adapt.SEQ_RDE, adapt.QPSK, 8) == (adapt.MODE_CMA, adapt.MODE_CMA)
    # above P = 8 the decision error takes the FIR from CPR on
    assert adapt.modes(adapt.SEQ_CPR, adapt.QAM16, 16) == (adapt.MODE_DD, adapt.MODE_RDE)
    assert adapt.modes(adapt.SEQ_RDE, adapt.QPSK, 64) == (adapt.MODE_DD, adapt.MODE_CMA)


def test_decision_error_rotated_back():
    rng = np.random.default_rng(RNG_SEED + 1)
    levels = np.array([-972, -324, 324, 972])
    for fmt in (adapt.QPSK, adapt.QAM16):
        count = 2000
        if fmt == adapt.QAM16:
            clean = rng.choice(levels, count) + 1j * rng.choice(levels, count)
        else:
            clean = rng.choice([-724, 724], count) + 1j * rng.choice([-724, 724], count)
        known = rng.random(count) < 0.2
        ref_i, ref_q = rng.integers(0, 2, count), rng.integers(0, 2, count)
        level = adapt.REF_LEVEL[fmt]
        clean = np.where(known, level * ((1 - 2 * ref_i) + 1j * (1 - 2 * ref_q)), clean)
        noisy = clean + 60 * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        zi, zq = np.rint(noisy.real).astype(np.int64), np.rint(noisy.imag).astype(np.int64)
        theta = rng.integers(0, 1024, count)
        emi, emq, eci, ecq = adapt.dd_error(zi, zq, fmt, known, ref_i, ref_q, theta)
        target = clean
        assert np.array_equal(eci + 1j * ecq, target - (zi + 1j * zq)), "decision or reference target"
        expected = (target - (zi + 1j * zq)) * np.exp(2j * np.pi * theta / 1024)
        deviation = np.abs(emi + 1j * emq - expected).max()
        print(f"decision error format {fmt}: largest rotation deviation {deviation:.2f} LSB")
        assert deviation < 2.5
    # decision thresholds of 16QAM
    assert list(adapt.decide(np.array([648, 647, 0, -1, -648, -649]), adapt.QAM16)) == [972, 324, 324, -324, -324, -972]


def decision_beat_errors(fmt, kind, z, refs, p=8, state=adapt.SEQ_LOCKED):
    """(emi, emq) of X and Y that the model schedules for one cp_pre beat at zero phase, seen while S is state.

    z and refs are indexed by polarization, dimension and lane; refs are the
    sign bits of the reference symbols (1 negative).
    """
    words = [sum((int(refs[pol, 0, k]) << (2 * k)) | (int(refs[pol, 1, k]) << (2 * k + 1)) for k in range(p))
             for pol in range(2)]
    tag = Tag(token=1, trn=int(kind == "trn"), plt=int(kind == "plt"), ref_x=words[0], ref_y=words[1])
    rec = {"cp_pre_tag": tag.encode(p), "cm_pend_format": fmt, "cm_pend_mu": adapt.RST_MU}
    for pol, name in enumerate("xy"):
        for dim, part in enumerate("iq"):
            rec[f"cp_pre_{name}{part}"] = fxp.pack(z[pol, dim], fxp.SW)
    model = adapt.AdaptModel(p, NTAPS)
    model.state = state
    model.decision_beat(rec, 0)
    [(event, (mode, ex, ey, _, _, _))] = [item for items in model.pipe.values() for item in items]
    assert event == "decision" and mode == adapt.MODE_DD
    return np.array([ex, ey])


def test_training_lanes_take_the_decision():
    """Every lane of a trn beat is decided, whatever its references; a plt beat takes its reference on lane 0.

    The received training symbols are corners unrelated to the references,
    as in a corrupted training, so a reference target would give errors of
    up to twice the corner level.
    """
    rng = np.random.default_rng(RNG_SEED + 9)
    p = 8
    levels = {adapt.QPSK: np.array([-724, 724]), adapt.QAM16: np.array([-972, -324, 324, 972])}
    for fmt in (adapt.QPSK, adapt.QAM16):
        level = adapt.REF_LEVEL[fmt]
        for kind in ("trn", "plt"):
            sent = rng.choice(levels[fmt], (2, 2, p))
            if kind == "trn":
                sent = np.where(sent > 0, level, -level)
            # noise well inside half the level spacing, so every decision gives the sent level
            z = sent + rng.integers(-60, 61, sent.shape)
            refs = rng.integers(0, 2, (2, 2, p))
            errors = [decision_beat_errors(fmt, kind, z, refs ^ flip) for flip in (0, 1)]
            for flip, error in enumerate(errors):
                target = sent.copy()
                if kind == "plt":
                    target[:, :, 0] = np.where((refs[:, :, 0] ^ flip) == 1, -level, level)
                deviation = np.abs(error - (target - z)).max()
                print(f"format {fmt}, {kind} beat, references flipped {flip}: largest deviation {deviation} LSB")
                assert deviation <= 2, f"{kind} beat target is not the decision (format {fmt})"
            # the references of a training are not read, and a pilot's only on lane 0
            lanes = np.flatnonzero(np.any(errors[0] != errors[1], axis=(0, 1)))
            expected = [] if kind == "trn" else [0]
            assert list(lanes) == expected, f"{kind} references changed the error on lanes {list(lanes)}"


# FIR error source and pilot target by S. The tracker stays the identity, so the error at the FIR is em itself.

IDLE, WAIT, CMA, FRAME, FOE = adapt.SEQ_IDLE, adapt.SEQ_WAIT, adapt.SEQ_CMA, adapt.SEQ_FRAME, adapt.SEQ_FOE
CPR, RDE, DD, LOCKED = adapt.SEQ_CPR, adapt.SEQ_RDE, adapt.SEQ_DD, adapt.SEQ_LOCKED
# ADAPT_ERR.MODE by S in 16QAM, from the table of Modes: 0 none, 1 CMA, 2 RDE, 3 decision
SOURCE_UP_TO_P8 = {IDLE: 0, WAIT: 0, CMA: 1, FRAME: 1, FOE: 2, CPR: 2, RDE: 2, DD: 3, LOCKED: 3}
SOURCE_ABOVE_P8 = {state: 3 if state in (CPR, RDE) else mode for state, mode in SOURCE_UP_TO_P8.items()}


def back_rotated(ec):
    """em at zero phase: zm_sincos gives cos 0 = 2047, so em = rnd_11(2047 ec)."""
    return (ec * 2047 + 1024) >> 11


def error_fields(model):
    """POWER and MODE of ADAPT_ERR at the end of a run."""
    word = model.expect["err"][-1]["err"]
    return word & 0xFFFF, (word >> 24) & 3


def source_run(p, state, fmt, beats=8):
    """Beats on mi and cp_pre in every clock while S holds state.

    The mimo outputs and regressors are zero, so every blind error is zero and
    no coefficient moves. Every cp_pre lane is a data symbol 200 off its
    decision on I and Q.
    """
    z_i, z_q = (1172, 124) if fmt == adapt.QAM16 else (924, -524)
    records = []
    for clock in range(beats + 20):
        rec = idle(cfg_ctrl=2, cfg_adapt_ctrl=adapt.RST_ADAPT_CTRL, seq_state=state, cm_pend_mu=adapt.RST_MU,
                   cm_pend_format=fmt)
        if 2 <= clock < 2 + beats:
            tag = Tag(token=int(clock == 2)).encode(p)
            rec.update(mi_valid=1, mi_tag=tag, mi_reg_valid=1, fo_valid=1, fo_phase=0, cp_pre_valid=1, cp_pre_tag=tag)
            for name in "xy":
                rec[f"cp_pre_{name}i"] = fxp.pack(np.full(p, z_i), fxp.SW)
                rec[f"cp_pre_{name}q"] = fxp.pack(np.full(p, z_q), fxp.SW)
        records.append(rec)
    return run(adapt.AdaptModel(p, NTAPS), records)


@pytest.mark.parametrize("fmt", [adapt.QAM16, adapt.QPSK], ids=["16qam", "qpsk"])
@pytest.mark.parametrize("p", [8, 16, 64])
def test_fir_error_source_by_state_and_p(p, fmt):
    """Above P = 8 the FIR takes the decision error in CPR and RDE, up to P = 8 the blind error."""
    table = SOURCE_ABOVE_P8 if p > 8 else SOURCE_UP_TO_P8
    lanes = min(p, 16)
    # 16QAM decides 1172 as 972 and 124 as 324, QPSK 924 as 724 and -524 as -724, so ec is +/-200
    em = back_rotated(-200), back_rotated(200)
    assert em == (-200, 200)
    decision_power = (lanes * 2 * (em[0] ** 2 + em[1] ** 2)) >> (1 + lanes.bit_length() - 1 + 8)
    assert decision_power == 312
    for state, mode in table.items():
        if fmt == adapt.QPSK and mode == 2:
            mode = 1
        power, seen = error_fields(source_run(p, state, fmt))
        print(f"P={p} format {fmt} S={state}: MODE {seen}, POWER {power}")
        assert seen == mode, f"S={state}: FIR error {seen}, expected {mode}"
        assert power == (decision_power if mode == 3 else 0), f"S={state}: POWER {power}"


def pilot_run(p, beat_state, later_state, z_lane0, refs_lane0, beat_clock=5):
    """One 16QAM pilot beat on cp_pre in beat_clock, S being beat_state up to that clock and later_state after it.

    S is the registered seq_state, so the input of clock c is S in clock c + 1.
    Lanes other than 0 sit on their decisions.
    """
    ref = refs_lane0[0] | refs_lane0[1] << 1
    tag = Tag(token=1, plt=1, ref_x=ref, ref_y=ref).encode(p)
    records = []
    for clock in range(beat_clock + 24):
        rec = idle(cfg_ctrl=2, cfg_adapt_ctrl=adapt.RST_ADAPT_CTRL, cm_pend_mu=adapt.RST_MU,
                   cm_pend_format=adapt.QAM16, seq_state=beat_state if clock < beat_clock else later_state)
        if clock == beat_clock:
            rec.update(cp_pre_valid=1, cp_pre_tag=tag, fo_valid=1, fo_phase=0)
            for name in "xy":
                for part, value, rest in (("i", z_lane0[0], 972), ("q", z_lane0[1], -324)):
                    lanes = np.full(p, rest)
                    lanes[0] = value
                    rec[f"cp_pre_{name}{part}"] = fxp.pack(lanes, fxp.SW)
        records.append(rec)
    return run(adapt.AdaptModel(p, NTAPS), records)


# lane 0 of the pilot is (660, -640) and its reference (-972, -972): decided (972, -324), ec = (312, 316),
# or from the reference ec = (-1632, -332)
PILOT_Z = (660, -640)
PILOT_REFS = (1, 1)
DECIDED_EC = (312, 316)
REFERENCE_EC = (-1632, -332)
# POWER of each target, both polarizations on lane 0 only: W >> (1 + a + 8)
PILOT_POWER = {8: {"decided": 96, "reference": 1352}, 16: {"decided": 48, "reference": 676}}
# (S in the clock of the beat, S from the next clock on)
PILOT_CASES = [(CPR, CPR), (CPR, RDE), (CPR, DD), (FOE, RDE), (FOE, DD), (RDE, RDE), (RDE, CPR), (RDE, DD),
               (RDE, LOCKED), (DD, DD), (DD, RDE), (LOCKED, LOCKED), (LOCKED, CPR)]


def takes_reference(p, state):
    """Up to P = 8 a pilot takes its reference in every state, above it only in DD and LOCKED."""
    return p <= 8 or state in (DD, LOCKED)


@pytest.mark.parametrize("p", [8, 16])
def test_pilot_reference_by_state_and_p(p):
    """Lane 0 of a plt beat takes its reference in every S up to P = 8, above it only while S of its cp_pre
    clock is DD or LOCKED.

    Other lanes are decided. The error enters if S names the decision error
    six clocks after the beat, which above P = 8 holds from CPR on.
    """
    # the target is that of the beat's own S, on lane 0 only, and a trn beat is decided in every state
    rng = np.random.default_rng(RNG_SEED + 12)
    z = np.empty((2, 2, p), dtype=np.int64)
    z[:, 0], z[:, 1] = 972, -324
    z[:, :, 0] = PILOT_Z
    for state in SOURCE_UP_TO_P8:
        refs = rng.integers(0, 2, (2, 2, p))
        refs[:, :, 0] = PILOT_REFS
        ec = REFERENCE_EC if takes_reference(p, state) else DECIDED_EC
        pilot = decision_beat_errors(adapt.QAM16, "plt", z, refs, p, state)
        training = decision_beat_errors(adapt.QAM16, "trn", z, refs, p, state)
        for pol in range(2):
            assert [int(pilot[pol, dim, 0]) for dim in range(2)] == [back_rotated(v) for v in ec], f"S={state}"
            assert [int(training[pol, dim, 0]) for dim in range(2)] == [back_rotated(v) for v in DECIDED_EC]
        assert not np.any(pilot[:, :, 1:]) and not np.any(training[:, :, 1:]), "other lanes sit on their decisions"

    # through the pipeline: the S of the beat's clock picks the target, the S of its entry the source
    shift = 1 + min(p, 16).bit_length() - 1 + 8
    for target, ec in (("decided", DECIDED_EC), ("reference", REFERENCE_EC)):
        power = (2 * sum(back_rotated(v) ** 2 for v in ec)) >> shift
        assert power == PILOT_POWER[p][target]
    for beat_state, later_state in PILOT_CASES:
        enters = later_state in (DD, LOCKED) or (p > 8 and later_state in (CPR, RDE))
        target = "reference" if takes_reference(p, beat_state) else "decided"
        power, mode = error_fields(pilot_run(p, beat_state, later_state, PILOT_Z, PILOT_REFS))
        print(f"P={p} pilot beat in S={beat_state}, then S={later_state}: MODE {mode}, POWER {power} ({target})")
        if enters:
            assert (mode, power) == (3, PILOT_POWER[p][target]), f"S {beat_state} then {later_state}"
        else:
            assert (mode, power) == (0, 0), f"S {beat_state} then {later_state}: the error entered the FIR"


# ad_converged under a run of blocks below threshold. Beats are on mi and cp_pre in every clock from clock 2,
# so with a block of 2^b beats COUNT = k from the clock after the block sum of beat 2^b k - 1: clock 2^b k + 15
# for a decision error (end of t + 13) and 2^b k + 14 for a blind one (end of t + 12). ad_converged follows
# COUNT one clock later, so it rises in clock 2^b N + 16 (decision) or 2^b N + 15 (blind), N being the least
# COUNT that it takes: CONV_BLOCKS, or above P = 8 under the decision error also 128 / 2^b.
# (P, S, BLOCK, CONV_BLOCKS, clock in which ad_converged rises)
CONVERGENCE_CASES = [
    (8, DD, 0, 16, 32),           # N = 16
    (8, LOCKED, 1, 16, 48),       # 2 x 16 + 16
    (8, DD, 4, 4, 80),            # 16 x 4 + 16
    (16, DD, 0, 16, 144),         # N = 128 from the decision term, not 16
    (16, LOCKED, 0, 16, 144),
    (16, CPR, 0, 16, 144),        # the decision error from CPR on
    (16, RDE, 0, 16, 144),
    (16, DD, 1, 16, 144),         # 2 x 64 + 16
    (16, DD, 2, 16, 144),         # 4 x 32 + 16
    (16, DD, 3, 4, 144),          # 8 x 16 + 16
    (16, DD, 4, 4, 144),          # 16 x 8 + 16
    (16, DD, 7, 4, 144),          # BLOCK above 4 acts as 4
    (16, DD, 4, 16, 272),         # 16 x 16 + 16, CONV_BLOCKS above 128 / 16
    (16, DD, 0, 200, 216),        # 200 + 16, CONV_BLOCKS above 128
    (16, FOE, 0, 16, 31),         # blind RDE error: 16 + 15, no decision term
    (64, DD, 0, 16, 144),
    (64, CPR, 2, 8, 144),
]


def convergence_records(p, state, adapt_ctrl, clocks, adapt_off=range(0), later=None, switch=None):
    """Zero mimo outputs, whose blind error is zero, and cp_pre symbols 200 off their 16QAM decisions, whose
    decision POWER is 312 at every P, below the reset DD_THR of 410.

    CTRL.ADAPT_EN is low in adapt_off, and seq_state is state until clock
    switch and later from it on.
    """
    records = []
    for clock in range(clocks):
        seq_state = later if switch is not None and clock >= switch else state
        rec = idle(cfg_ctrl=0 if clock in adapt_off else 2, cfg_adapt_ctrl=adapt_ctrl, seq_state=seq_state,
                   cm_pend_mu=adapt.RST_MU, cm_pend_format=adapt.QAM16)
        if clock >= 2:
            tag = Tag(token=int(clock == 2)).encode(p)
            rec.update(mi_valid=1, mi_tag=tag, mi_reg_valid=1, fo_valid=1, fo_phase=0, cp_pre_valid=1, cp_pre_tag=tag)
            for name in "xy":
                rec[f"cp_pre_{name}i"] = fxp.pack(np.full(p, 1172), fxp.SW)
                rec[f"cp_pre_{name}q"] = fxp.pack(np.full(p, 124), fxp.SW)
        records.append(rec)
    return records


def converged_events(model):
    return [(event["clock"], event["converged"]) for event in model.expect["converged"]]


@pytest.mark.parametrize("p, state, block, conv_blocks, rise", CONVERGENCE_CASES,
                         ids=[f"p{p}-s{state}-b{block}-n{blocks}" for p, state, block, blocks, _ in CONVERGENCE_CASES])
def test_convergence_waits_for_128_decision_beats_above_p8(p, state, block, conv_blocks, rise):
    """Above P = 8 ad_converged under the decision error also waits for COUNT >= 128 / 2^b; up to P = 8 and
    under a blind error it rises at CONV_BLOCKS."""
    adapt_ctrl = (adapt.RST_ADAPT_CTRL & ~(0xFF << 24) & ~(7 << 8)) | (conv_blocks << 24) | (block << 8)
    model = run(adapt.AdaptModel(p, NTAPS), convergence_records(p, state, adapt_ctrl, 300))
    events = converged_events(model)
    counts = [(event["clock"], (event["err"] >> 16) & 0xFF, (event["err"] >> 24) & 3) for event in model.expect["err"]]
    decision = state in (DD, LOCKED) or (p > 8 and state in (CPR, RDE))
    print(f"P={p} S={state} BLOCK={block} CONV_BLOCKS={conv_blocks}: ad_converged {events}")
    assert all(mode == (3 if decision else 2) for _, count, mode in counts if count), "MODE of the blocks"
    assert all(power == (312 if decision else 0) for power in
               (event["err"] & 0xFFFF for event in model.expect["err"][1:])), "POWER of the blocks"
    assert events == [(0, 0), (rise, 1)], f"ad_converged rises in clock {rise}"
    # COUNT in the clock before the rise is the least that it takes
    blocks = max(conv_blocks, 128 >> min(block, 4) if decision and p > 8 else 0)
    before = [count for clock, count, _ in counts if clock <= rise - 1][-1]
    assert before == blocks, f"COUNT {before} in clock {rise - 1}"


def test_convergence_term_follows_mode_and_adapt_en():
    """The decision term follows MODE of the clock itself, a block of another mode restarts COUNT at 1, and
    ADAPT_EN low sets ad_converged whatever COUNT."""
    assert adapt.decision_blocks(16, adapt.MODE_DD, 0) == 128
    assert adapt.decision_blocks(16, adapt.MODE_DD, 3) == 16
    assert adapt.decision_blocks(64, adapt.MODE_DD, 4) == 8
    assert adapt.decision_blocks(16, adapt.MODE_RDE, 0) == 0
    assert adapt.decision_blocks(16, adapt.MODE_CMA, 0) == 0
    assert adapt.decision_blocks(8, adapt.MODE_DD, 0) == 0
    assert adapt.decision_blocks(4, adapt.MODE_DD, 0) == 0

    # ADAPT_EN low in clocks 40 to 49 of a P = 16 decision run sets ad_converged in clocks 41 to 50, and
    # clears COUNT, which counts again from the beat that reaches the block sum in clock 50 and is 128 in clock 178
    model = run(adapt.AdaptModel(16, NTAPS), convergence_records(16, DD, adapt.RST_ADAPT_CTRL, 200, range(40, 50)))
    events = converged_events(model)
    print(f"P=16 DD, ADAPT_EN low in clocks 40 to 49: ad_converged {events}")
    assert events == [(0, 0), (41, 1), (51, 0), (179, 1)]

    # DD until S turns FOE in clock 61. The last decision beat (clock 54) leaves COUNT 53 from clock 68, short
    # of 128, and the first blind beat (clock 56) sets COUNT 1 and MODE RDE from clock 69. COUNT is 16 from
    # clock 84, so ad_converged rises in clock 85.
    model = run(adapt.AdaptModel(16, NTAPS),
                convergence_records(16, DD, adapt.RST_ADAPT_CTRL, 120, later=FOE, switch=60))
    events = converged_events(model)
    print(f"P=16 DD, then FOE from clock 61: ad_converged {events}")
    assert events == [(0, 0), (85, 1)]

    # FOE until S turns DD in clock 61. The blind COUNT is 16 from clock 30 and 54 from clock 68. The beat of
    # clock 55 enters both ways, and its decision error sets COUNT 1 and MODE decision from clock 69, which
    # is 128 from clock 196.
    model = run(adapt.AdaptModel(16, NTAPS),
                convergence_records(16, FOE, adapt.RST_ADAPT_CTRL, 220, later=DD, switch=60))
    events = converged_events(model)
    print(f"P=16 FOE, then DD from clock 61: ad_converged {events}")
    assert events == [(0, 0), (31, 1), (70, 0), (197, 1)]


def test_error_at_fir_is_tracker_hermitian():
    rng = np.random.default_rng(RNG_SEED + 2)
    angle = 0.7
    m = np.array([[np.cos(angle), -np.sin(angle) * np.exp(-0.4j)], [np.sin(angle) * np.exp(0.4j), np.cos(angle)]])
    m_re, m_im = to_fixed(m.reshape(4), 16384, 16)
    e = (rng.standard_normal((2, 64)) + 1j * rng.standard_normal((2, 64))) * 300
    ex, ey = to_fixed(e[0] / 1024), to_fixed(e[1] / 1024)
    (xr, xi), (yr, yi) = adapt.error_at_fir(ex, ey, m_re, m_im)
    fixed = (np.array(ex[0]) + 1j * np.array(ex[1]), np.array(ey[0]) + 1j * np.array(ey[1]))
    expected = ((m_re + 1j * m_im).reshape(2, 2) / 16384).conj().T @ np.stack(fixed)
    assert np.abs(xr + 1j * xi - expected[0]).max() < 1.0
    assert np.abs(yr + 1j * yi - expected[1]).max() < 1.0


def test_fir_write_is_an_lms_step():
    rng = np.random.default_rng(RNG_SEED + 3)
    lanes, lanes_log2, block_log2, mu = 8, 3, 1, 10
    acc_re = rng.integers(-1 << 20, 1 << 20, (4, NTAPS))
    acc_im = rng.integers(-1 << 20, 1 << 20, (4, NTAPS))
    sum_re = np.zeros((4, NTAPS), dtype=np.int64)
    sum_im = np.zeros((4, NTAPS), dtype=np.int64)
    mean = np.zeros((4, NTAPS), dtype=complex)
    for _ in range(1 << block_log2):
        ex = rng.integers(-400, 400, (2, lanes))
        ey = rng.integers(-400, 400, (2, lanes))
        reg_x = rng.integers(-1500, 1500, (2, lanes, NTAPS))
        reg_y = rng.integers(-1500, 1500, (2, lanes, NTAPS))
        g_re, g_im = adapt.fir_gradient(ex, ey, reg_x, reg_y)
        sum_re += g_re
        sum_im += g_im
        e = {0: ex, 1: ex, 2: ey, 3: ey}
        r = {0: reg_x, 1: reg_y, 2: reg_x, 3: reg_y}
        for f in range(4):
            ef = e[f][0] + 1j * e[f][1]
            rf = r[f][0] + 1j * r[f][1]
            mean[f] += (ef[:, None] * np.conj(rf)).sum(axis=0) / 1024 / 1024
    mean /= lanes << block_log2
    active = adapt.active_taps(NTAPS, 11)
    new_re, new_im = adapt.fir_write(acc_re, acc_im, sum_re, sum_im, mu, lanes_log2, block_log2, 0, active)
    step = ((new_re - acc_re) + 1j * (new_im - acc_im)) / (1 << 22)
    assert np.all(new_re[:, ~active] == 0) and np.all(new_im[:, ~active] == 0), "inactive taps cleared"
    deviation = np.abs(step[:, active] - mean[:, active] * 2.0 ** -mu).max() * (1 << 22)
    print(f"FIR write: largest deviation from the LMS step {deviation:.2f} accumulator LSB")
    assert deviation <= 1.0
    # leakage drains acc / 2^L on a zero gradient
    zero = np.zeros((4, NTAPS), dtype=np.int64)
    leak_re, _ = adapt.fir_write(acc_re, acc_im, zero, zero, mu, lanes_log2, block_log2, 6, active)
    assert np.array_equal(leak_re[:, active], (acc_re - (acc_re >> 6))[:, active])
    big = np.full((4, NTAPS), 1 << 40, dtype=np.int64)
    sat_re, _ = adapt.fir_write(acc_re, acc_im, big, big, 0, 0, 2, 0, np.ones(NTAPS, bool))
    assert np.all(sat_re == (1 << 23) - 1)
    assert adapt.block_power((1 << 20) * 2 * 8 * 2, 3, 1) == 4096


def rotated_channel(rng, count, angle, phi):
    u = np.array([[np.cos(angle), -np.sin(angle) * np.exp(-1j * phi)],
                  [np.sin(angle) * np.exp(1j * phi), np.cos(angle)]])
    return u @ np.stack([qpsk(rng, count), qpsk(rng, count)]), u


def unit_form():
    return np.array([16384 << 8, 0], dtype=np.int64), np.zeros(2, dtype=np.int64)


def form_matrix(acc_re, acc_im):
    m_re, m_im = adapt.form_elements(acc_re, acc_im)
    return (m_re + 1j * m_im).reshape(2, 2) / 16384


def test_tracker_loop_undoes_a_rotation():
    """Closed loop of the bit-exact tracker update on a rotated QPSK signal."""
    rng = np.random.default_rng(RNG_SEED + 4)
    lanes, lanes_log2, mu = 8, 3, 2
    beats = 1500
    field, u = rotated_channel(rng, lanes * beats, 0.6, 0.5)
    acc_re, acc_im = unit_form()
    for b in range(beats):
        m = form_matrix(acc_re, acc_im)
        out = m @ field[:, b * lanes:(b + 1) * lanes]
        x, y = to_fixed(out[0]), to_fixed(out[1])
        q = adapt.tracker_q(x, y, lanes_log2)
        step = adapt.tracker_step(q, *adapt.views(acc_re, acc_im))
        correction = adapt.renormalization(*adapt.views(acc_re, acc_im))
        acc_re, acc_im = adapt.matrix_write(acc_re, acc_im, *step, mu + 6, correction)
    total = m @ u
    crosstalk = np.abs(total[0, 1]) ** 2 + np.abs(total[1, 0]) ** 2
    diagonal = np.abs(total[0, 0]) ** 2 + np.abs(total[1, 1]) ** 2
    det = np.linalg.det(m)
    print(f"tracker after {beats} beats: crosstalk {10 * np.log10(crosstalk / diagonal):.1f} dB, "
          f"determinant {abs(det):.4f} at {np.angle(det):+.4f} rad")
    assert crosstalk < 0.01 * diagonal
    assert abs(abs(det) - 1) < 0.005 and abs(np.angle(det)) < 1e-3, "the tracker keeps no gain or common phase"


def test_rotation_loop_undoes_a_rotation():
    """Closed loop of the bit-exact rotation update through a unit FIR and tracker."""
    rng = np.random.default_rng(RNG_SEED + 5)
    lanes, lanes_log2, mu = 8, 3, 2
    beats = 1500
    field, u = rotated_channel(rng, lanes * beats, -0.5, 1.1)
    taps_re = np.zeros((4, NTAPS), dtype=np.int64)
    taps_re[0, 7] = taps_re[3, 7] = 16384
    g_re, g_im = adapt.detector_response(taps_re, np.zeros_like(taps_re), NTAPS)
    assert list(g_re) == [4096, 0, 0, 4096]
    q_re, q_im = adapt.rotation_q(*adapt.form_elements(*unit_form()), g_re.reshape(4), g_im.reshape(4))
    assert list(q_re) == [16384, 0, 0, 16384] and not np.any(q_im)
    acc_re, acc_im = unit_form()
    for b in range(beats):
        r = form_matrix(acc_re, acc_im)
        rotated = r @ field[:, b * lanes:(b + 1) * lanes]
        ex = adapt.blind_error(*to_fixed(rotated[0]), adapt.MODE_CMA, adapt.QPSK)[:2]
        ey = adapt.blind_error(*to_fixed(rotated[1]), adapt.MODE_CMA, adapt.QPSK)[:2]
        # the regressors are taken after the rotation stage
        wx, wy = to_fixed(rotated[0]), to_fixed(rotated[1])
        step = adapt.rotation_step(ex, ey, wx, wy, q_re, q_im, *adapt.views(acc_re, acc_im), lanes_log2)
        correction = adapt.renormalization(*adapt.views(acc_re, acc_im))
        acc_re, acc_im = adapt.matrix_write(acc_re, acc_im, *step, mu + 7, correction)
    total = r @ u
    crosstalk = np.abs(total[0, 1]) ** 2 + np.abs(total[1, 0]) ** 2
    diagonal = np.abs(total[0, 0]) ** 2 + np.abs(total[1, 1]) ** 2
    det = np.linalg.det(r)
    print(f"rotation after {beats} beats: crosstalk {10 * np.log10(crosstalk / diagonal):.1f} dB, "
          f"determinant {abs(det):.4f} at {np.angle(det):+.4f} rad")
    assert crosstalk < 0.01 * diagonal
    assert abs(abs(det) - 1) < 0.005 and abs(np.angle(det)) < 1e-3, "the rotation keeps no gain or common phase"


def test_round_half_even_is_odd_symmetric():
    values = np.arange(-4096, 4097, dtype=np.int64)
    for shift in (1, 3, 9):
        rounded = adapt.rne(values, shift)
        assert np.array_equal(rounded, -adapt.rne(-values, shift))
        assert np.all(np.abs(rounded - values / 2.0 ** shift) <= 0.5)
        ties = values[values % (1 << shift) == 1 << (shift - 1)]
        assert np.all(adapt.rne(ties, shift) % 2 == 0), "a tie goes to the even neighbour"
        assert abs(int(np.sum(rounded)) - float(np.sum(values)) / 2 ** shift) < 1
    assert adapt.rne(np.int64(7), 0) == 7


def test_renormalization_pulls_the_norm_back():
    """Loop writes on every clock with no step, each adding the correction of five clocks before."""
    zero = np.zeros(2, dtype=np.int64)
    for scale in (0.9, 1.1):
        acc_re = np.array([int(0.6 * scale * (1 << 22)), int(-0.48 * scale * (1 << 22))], dtype=np.int64)
        acc_im = np.array([int(0.64 * scale * (1 << 22)), 0], dtype=np.int64)
        delayed = [adapt.views(acc_re, acc_im)] * 5
        norms = []
        for _ in range(80):
            view_re, view_im = adapt.views(acc_re, acc_im)
            norms.append(float(np.sum(view_re.astype(float) ** 2 + view_im.astype(float) ** 2)) / (1 << 28))
            delayed.append((view_re, view_im))
            acc_re, acc_im = adapt.matrix_write(acc_re, acc_im, zero, zero, 14,
                                                adapt.renormalization(*delayed.pop(0)))
        errors = np.abs(np.array(norms) - 1)
        print(f"norm from {norms[0]:.3f}: error down by {errors[0] / errors[25]:.1f} after 25 writes, "
              f"{errors[0] / errors[50]:.1f} after 50")
        assert np.all(np.diff(np.sign(np.array(norms[:60]) - 1)) == 0), "the norm overshoots"
        assert errors[50] < errors[0] / 10
    assert adapt.matrix_write(zero, zero, zero, zero, 14, adapt.renormalization(zero, zero))[0].tolist() == [0, 0]


def test_matrix_words_keep_the_form():
    model = adapt.AdaptModel(8, NTAPS)
    records = []
    element = {256: (1000, -2000), 257: (-32768, 300), 258: (5, -6), 259: (7000, -32768)}
    for index, (re, im) in element.items():
        window_access(records, 1, index, word(re, im))
    for index in (256, 257, 258, 259):
        window_access(records, 0, index)
    run(model, records)
    reads = [answer["rdata"] for answer in model.expect["window"][4:]]
    # 258 sets b = -conj(v) and 259 sets a = conj(v), later than 256 and 257
    a = (7000, 32767)
    b = (-5, -6)
    expected = [word(*a), word(*b), word(5, -6), word(7000, -32767)]
    assert reads == expected, [hex(value) for value in reads]


def test_status_after_reset():
    model = adapt.AdaptModel(8, NTAPS)
    run(model, [idle(cfg_ctrl=2) for _ in range(20)])
    det = {}
    for event in model.expect["status"]:
        det[event["clock"]] = event["status"] >> 16
    shown = [0] * 20
    value = 0
    for clock in range(20):
        value = det.get(clock, value)
        shown[clock] = value
    print("DET by clock after reset:", shown)
    assert shown[:8] == [0] * 8 and shown[8:] == [256] * 12


def test_centering_and_centroid():
    taps_re = np.zeros((4, NTAPS), dtype=np.int64)
    taps_im = np.zeros((4, NTAPS), dtype=np.int64)
    taps_re[0, 7 + 2] = taps_re[3, 7 + 2] = 16384
    moment, energy = adapt.centroid(taps_re, taps_im)
    assert (moment, energy) == (2 * 2 * 64 * 64, 2 * 64 * 64)
    assert adapt.centering_request(moment, energy) == 1
    assert adapt.centering_request(-moment, energy) == -1
    assert adapt.centering_request(energy, energy) == 0
    assert adapt.centering_request(0, 0) == 0, "no shift without tap energy"
    word = adapt.centroid_register(moment, energy)
    assert word & 0xFFFF == moment >> 4 and word >> 16 == energy >> 4
    shifted_re, _ = adapt.shift_rows(taps_re << 8, taps_im << 8, range(4), 1)
    assert adapt.centroid(adapt.acc_value(shifted_re), taps_im) == (0, energy)


def test_rotation_q_is_the_conjugate_transpose():
    rng = np.random.default_rng(RNG_SEED + 7)
    m_re, m_im = rng.integers(-16384, 16384, 4), rng.integers(-16384, 16384, 4)
    g_re, g_im = rng.integers(-4096, 4096, 4), rng.integers(-4096, 4096, 4)
    q_re, q_im = adapt.rotation_q(m_re, m_im, g_re, g_im)
    n = ((m_re + 1j * m_im).reshape(2, 2) @ (g_re + 1j * g_im).reshape(2, 2)) / 4096
    q = (q_re + 1j * q_im).reshape(2, 2)
    assert np.abs(q - np.clip(n.real, -32768, 32767).T + 1j * np.clip(n.imag, -32768, 32767).T).max() <= 1.5


def test_convergence_count():
    assert adapt.convergence_count(5, 100, 410, adapt.MODE_DD, adapt.MODE_DD) == 6
    assert adapt.convergence_count(5, 100, 410, adapt.MODE_DD, adapt.MODE_RDE) == 1
    assert adapt.convergence_count(5, 410, 410, adapt.MODE_DD, adapt.MODE_DD) == 0
    assert adapt.convergence_count(255, 0, 410, adapt.MODE_DD, adapt.MODE_DD) == 255


def test_cma_floor_is_the_noiseless_16qam_error_power():
    points = framing.constellation(framing.QAM16)
    radius = np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)
    power = np.mean(np.abs(points) ** 2 * (radius - np.abs(points) ** 2) ** 2) * 4096
    print(f"CMA error power of noiseless 16QAM: {power:.1f} (1.0 = 4096), floor {adapt.CMA_FLOOR_16QAM}")
    assert abs(power - adapt.CMA_FLOOR_16QAM) < 1


def test_reseed_on_accumulators():
    rng = np.random.default_rng(RNG_SEED + 6)
    acc_re = rng.integers(-1 << 23, 1 << 23, (4, NTAPS))
    acc_im = rng.integers(-1 << 23, 1 << 23, (4, NTAPS))
    acc_im[0, 3] = -(1 << 23)
    new_re, new_im = adapt.reseed_acc(acc_re, acc_im)
    assert np.array_equal(new_re[3], acc_re[0, ::-1])
    assert np.array_equal(new_im[3], np.minimum(-acc_im[0, ::-1], (1 << 23) - 1))
    assert new_im[3, NTAPS - 1 - 3] == (1 << 23) - 1
    assert np.array_equal(new_re[2], np.minimum(-acc_re[1, ::-1], (1 << 23) - 1))
    assert np.array_equal(new_im[2], acc_im[1, ::-1])
    assert np.array_equal(new_re[:2], acc_re[:2])


# start taps and rotation rate path above P = 8

START_TABLE = {
    1: (16384,),
    3: (8300, 4042),
    5: (9614, 4682, -1297),
    7: (10534, 5130, -1421, -784),
    9: (9688, 4716, -1307, -721, 660, 0),
    11: (9688, 4716, -1307, -721, 660, 0),
    13: (9900, 4819, -1335, -737, 674, 0, -179),
    15: (9838, 4790, -1327, -732, 670, 0, -178, 50),
}
TOP24 = (1 << 23) - 1
VMAX = 64 * 32767


def expected_start(p, ntaps, row=None):
    """hxx and hyy of the start row N (NTAPS unless given): the unit tap up to P = 8, the table of L(k) above."""
    centre = (ntaps - 1) // 2
    taps = np.zeros(ntaps, dtype=np.int64)
    if p <= 8:
        taps[centre] = 16384
        return taps
    row = ntaps if row is None else row
    for k, value in enumerate(START_TABLE[min(row, 15)][: row // 2 + 1]):
        taps[centre + k] = taps[centre - k] = value
    return taps


@pytest.mark.parametrize("p, ntaps", [(4, 25), (8, 15), (16, 7), (16, 9), (16, 11), (16, 13), (16, 15), (64, 15),
                                     (64, 25)])
def test_reset_taps(p, ntaps):
    start = expected_start(p, ntaps)
    assert start.sum() == 16384
    model = adapt.AdaptModel(p, ntaps)
    assert np.array_equal(model.taps_re[0], start << 8) and np.array_equal(model.taps_re[3], start << 8)
    assert not np.any(model.taps_re[1:3]) and not np.any(model.taps_im)
    assert model.detector() == 256, "the start taps have the flat response of the unit tap"

    # every tap of hxx and hyy reads back through the window
    records = []
    for f in (0, 3):
        for n in range(ntaps):
            window_access(records, 0, f * 32 + n)
    run(model, records)
    reads = [answer["rdata"] for answer in model.expect["window"]]
    assert reads == [word(int(value), 0) for value in start] * 2
    print(f"P={p} NTAPS={ntaps}: hxx and hyy start as {start.tolist()}")


@pytest.mark.parametrize("p, ntaps", [(8, 15), (16, 7), (64, 15)])
def test_restart_loads_the_start_taps(p, ntaps):
    centre = (ntaps - 1) // 2
    records = []
    window_access(records, 1, centre, word(1234, -55))
    window_access(records, 1, 32, word(77, 88))
    window_access(records, 1, 3 * 32 + centre - 1, word(-500, 9))
    window_access(records, 1, adapt.WORD_ROT + 1, word(3000, -4000))
    records += [idle(cfg_ctrl=2) for _ in range(4)]
    clear_clock = len(records)
    records.append(idle(cfg_ctrl=2, seq_clear=1))
    records += [idle(cfg_ctrl=2) for _ in range(20)]
    model = run(adapt.AdaptModel(p, ntaps), records)
    loads = model.expect["taps"]
    assert len(loads) == 1 and loads[0]["clock"] == clear_clock + 1 + adapt.TAPS_DELAY and loads[0]["mark"] == 0
    re = loads[0]["taps_re"].reshape(4, ntaps)
    start = expected_start(p, ntaps)
    assert np.array_equal(re[0], start) and np.array_equal(re[3], start)
    assert not np.any(re[1:3]) and not np.any(loads[0]["taps_im"])
    rot = model.expect["rot"][0]
    assert list(rot["rot_re"]) == [16384, 0, 0, 16384] and not np.any(rot["rot_im"])


# gain of each start row relative to zero frequency, in dB at 0.3, 0.4, 0.5, 0.6 and 0.8 Rs, as specified
START_RESPONSE = {
    7: ("+1.26", "+0.46", "-1.76", "-5.8", "-25"),
    9: ("0.0", "-0.05", "-1.60", "-6.1", "-36"),
    13: ("0.0", "+0.08", "-1.20", "-6.0", "-58"),
    15: ("0.0", "-0.02", "-1.25", "-6.0", "-50"),
}


def row_response(taps, frequencies):
    """Gain in dB of taps spaced half a symbol apart, relative to zero frequency, at frequencies in Rs."""
    k = np.arange(taps.size) - (taps.size - 1) // 2
    gain = np.abs(np.exp(-1j * np.pi * np.outer(frequencies, k)) @ taps.astype(float)) / taps.sum()
    return 20 * np.log10(gain)


def test_start_rows_match_the_float_receiver_and_the_stated_response():
    for row in range(1, 26, 2):
        taps = adapt.start_taps(16, 25, row)[12 - row // 2: 13 + row // 2]
        assert np.array_equal(taps, float_rx.start_taps(row)), row
    for row, figures in START_RESPONSE.items():
        gain = row_response(adapt.start_taps(16, row), (0.3, 0.4, 0.5, 0.6, 0.8))
        print(f"{row} taps: " + ", ".join(f"{g:+.2f}" for g in gain) + " dB at 0.3, 0.4, 0.5, 0.6 and 0.8 Rs")
        # each figure holds to half a unit of its last digit
        for value, figure in zip(gain, figures):
            digits = len(figure.partition(".")[2])
            assert abs(value - float(figure)) <= 0.5 * 10.0**-digits, (row, figure, value)
        band = row_response(adapt.start_taps(16, row), np.linspace(0, 0.4, 401))
        if row >= 9:
            assert np.all(np.abs(band) <= 0.3), "flat within 0.3 dB up to 0.4 Rs"
        else:
            assert 1.2 < band.max() < 1.3, "the 7-tap row rises by up to 1.3 dB"


def restart_records(ntaps, first_count, later_count):
    """Commit first_count, request a restart behind a re-seed and commit later_count while it waits.

    Returns the records and the clock of the later token beat.
    """
    records = [idle(cfg_ctrl=2) for _ in range(3)]
    records.append(idle(cfg_ctrl=2, mi_valid=1, mi_tag=1, cm_pend_taps=first_count))
    records += [idle(cfg_ctrl=2, cm_pend_taps=first_count) for _ in range(4)]
    records.append(idle(cfg_ctrl=2, seq_reseed=1))
    records += [idle(cfg_ctrl=2) for _ in range(2)]
    records.append(idle(cfg_ctrl=2, seq_clear=1))
    records += [idle(cfg_ctrl=2) for _ in range(3)]
    token_clock = len(records)
    records.append(idle(cfg_ctrl=2, mi_valid=1, mi_tag=1, cm_pend_taps=later_count))
    records += [idle(cfg_ctrl=2, cm_pend_taps=later_count) for _ in range(40)]
    return records, token_clock


@pytest.mark.parametrize("p, ntaps", [(8, 15), (16, 7), (16, 15), (64, 15), (64, 25)])
def test_restart_loads_the_row_of_the_active_count(p, ntaps):
    """A restart loads the start row N = min(2 floor(A / 2) + 1, NTAPS) of the count A of its own clock."""
    centre = (ntaps - 1) // 2
    for count in (0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 13, 14, 15, 24, 25, 31):
        row = min(2 * (count // 2) + 1, ntaps)
        # the restart waits behind the re-seed push, so the count of the request clock is another one
        other = ntaps if count != ntaps else 1
        records, token_clock = restart_records(ntaps, other, count)
        model = run(adapt.AdaptModel(p, ntaps), records)
        restart = model.expect["taps"][-1]
        assert restart["mark"] == 0 and restart["clock"] - adapt.TAPS_DELAY > token_clock
        re = restart["taps_re"].reshape(4, ntaps)
        start = expected_start(p, ntaps, row)
        assert np.array_equal(re[0], start) and np.array_equal(re[3], start), (count, re[0].tolist())
        assert not np.any(re[1:3]) and not np.any(restart["taps_im"])

        # the active taps sum to 16384 again and the inactive ones are zero
        active = np.abs(np.arange(ntaps) - centre) <= count // 2
        assert re[0][active].sum() == 16384 and not np.any(re[0][~active])
        assert model.detector(count) == 256, "the flat response of the unit tap under the active count"
        print(f"P={p} NTAPS={ntaps} A={count}: restart loads the row of {row} taps, {start[centre:].tolist()}")


def half_even(value, shift):
    """value / 2^shift rounded to the nearest integer, a tie to the even one."""
    return round(Fraction(int(value), 1 << shift))


def test_rate_terms_round_half_even():
    values = [0, 31, 32, 33, 95, 96, 97, -31, -32, -33, -96, -97, 12345, TOP24, -TOP24 - 1]
    for value in values:
        terms = adapt.rate_terms((value, -value, value // 3))
        assert terms == (half_even(value, 6), half_even(-value, 6), half_even(value // 3, 6)), value
    assert adapt.rate_terms((32, 96, -32)) == (0, 2, 0)


def test_rate_sums_clamp_at_vmax():
    assert adapt.RATE_MAX == VMAX == 2097088
    sums = np.array([VMAX - 5, -VMAX + 3, 100], dtype=np.int64)
    assert adapt.rate_sum(sums, (100, -100, -32768)).tolist() == [VMAX, -VMAX, 100 - 32768]
    assert adapt.rate_sum(sums, (-7, 2, 5)).tolist() == [VMAX - 12, -VMAX + 5, 105]
    # the weight multiplies the gradient before the clamp
    assert adapt.rate_sum(sums, (-7, 2, 5), 2).tolist() == [VMAX - 19, -VMAX + 7, 110]
    assert adapt.rate_sum(sums, (3, -2, -32768), 2).tolist() == [VMAX, -VMAX, 100 - 65536]
    # the clamp is symmetric, and a sum at it gives a rate term of exactly the 16-bit step limit
    at_limit = adapt.rate_sum(np.array([VMAX, -VMAX, 0], dtype=np.int64), (32767, -32768, 0), 2)
    assert at_limit.tolist() == [VMAX, -VMAX, 0]
    assert adapt.rate_terms(at_limit) == (32767, -32767, 0)
    assert adapt.rate_sum(at_limit, (-1, 1, 0)).tolist() == [VMAX - 1, -VMAX + 1, 0]


@pytest.mark.parametrize("state", range(9))
def test_rate_weight_by_state_and_tracker(state):
    """n is 2 with TRK_EN high and S neither DD nor LOCKED (IDLE and WAIT included), 1 otherwise."""
    assert adapt.rate_weight(state, 0) == 1, "the rotation loop alone takes n = 1"
    assert adapt.rate_weight(state, 1) == (1 if state in (adapt.SEQ_DD, adapt.SEQ_LOCKED) else 2)


def test_clamped_rate_term_still_lets_a_reversed_gradient_through():
    """p2 = sat16(rne_14(x + 2^14 rp)) moves off its limit for an opposite x when rp is at the clamp."""
    half = np.array([8192, 0, 0, 8192], dtype=np.int64)
    zero = np.zeros(4, dtype=np.int64)
    u = (np.array([64]), np.array([0]))
    # K = S / 2 with S[i][j] = e_i, so gp = (Im ex - Im ey) / 2 and so on
    ex, ey = (np.array([-900]), np.array([-1500])), (np.array([700]), np.array([1400]))
    gradient, _ = adapt.rotation_gradient(ex, ey, u, u, half, zero, 0)
    assert gradient == (-1450, -800, -50)
    clamped = adapt.rate_terms((VMAX, VMAX, VMAX))
    _, terms = adapt.rotation_gradient(ex, ey, u, u, half, zero, 0, clamped)
    assert terms == (32767 - 1450, 32767 - 800, 32767 - 50)
    # a sum grown on to the 24-bit range would hold the step at its limit whatever the gradient
    _, stuck = adapt.rotation_gradient(ex, ey, u, u, half, zero, 0, adapt.rate_terms((TOP24, TOP24, TOP24)))
    assert stuck == (32767, 32767, 32767)


def test_rate_enters_p2_and_q2_before_the_rounding():
    """p2 = sat16(rne_14(x + 2^14 rp)) with x = Im K00 - Im K11, and so for q2, against exact fractions."""
    # one lane, u = 64 on both polarizations and Q = I / 2, so S[i][j] = e_i and K = S / 2
    half = np.array([8192, 0, 0, 8192], dtype=np.int64)
    zero = np.zeros(4, dtype=np.int64)
    u = (np.array([64]), np.array([0]))
    for ex, ey in (((5, 7), (-3, 2)), ((4, -9), (1, 6)), ((-2047, 2047), (2047, -2047)), ((0, 0), (0, 0))):
        e_x = (np.array([ex[0]]), np.array([ex[1]]))
        e_y = (np.array([ey[0]]), np.array([ey[1]]))
        halves = (Fraction(ex[1] - ey[1], 2), Fraction(ex[0] - ey[0], 2), Fraction(ex[1] + ey[1], 2))
        gradient, terms = adapt.rotation_gradient(e_x, e_y, u, u, half, zero, 0)
        assert gradient == tuple(max(-32768, min(32767, round(v))) for v in halves)
        assert terms == gradient, "without rate terms p2 and q2 are gp and gq"
        for rate in ((1, -1, 3), (-5, 2, 0), (40000, -40000, 17), (131071, -131072, 1)):
            gradient_rate, terms = adapt.rotation_gradient(e_x, e_y, u, u, half, zero, 0, rate)
            assert gradient_rate == gradient, "the gradient leaves the rate terms out"
            assert terms == tuple(max(-32768, min(32767, round(v + r))) for v, r in zip(halves, rate))
    # a tie rounds after the rate term is added: 1/2 + 1 gives 2, where rne(1/2) + 1 would give 1
    one = (np.array([1]), np.array([0]))
    _, terms = adapt.rotation_gradient(one, (np.array([0]), np.array([0])), u, u, half, zero, 0, (0, 1, 0))
    assert terms[1] == 2


# FIR loop only, one beat per block, step shifts CMA 9, RDE 7, DD 5 and tracker 6
FIR_CTRL = 0x0001_0020
FIR_MU = 0x6579
STEP_FIELD = {adapt.MODE_CMA: 9, adapt.MODE_RDE: 7}


def own_rnd(value, shift):
    """rnd_s of the specification: floor(v / 2^s) plus bit s - 1 of v."""
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value >> shift) + ((value >> (shift - 1)) & 1)


def fir_run(p, ntaps, state, fmt, monkeypatch, beats=6):
    """Blind beats in a fixed state with the format committed on the first; every FIR write as (before, sums, after)."""
    rng = np.random.default_rng(RNG_SEED + 11 + p)
    model = adapt.AdaptModel(p, ntaps)
    writes = []
    real = adapt.fir_write

    def spy(acc_re, acc_im, sum_re, sum_im, *args):
        after = real(acc_re, acc_im, sum_re, sum_im, *args)
        writes.append(((acc_re.copy(), acc_im.copy()), (sum_re.copy(), sum_im.copy()), after))
        return after

    monkeypatch.setattr(adapt, "fir_write", spy)
    lanes = min(p, 16)
    records = []
    for clock in range(beats + 20):
        rec = idle(cfg_ctrl=2, cfg_adapt_ctrl=FIR_CTRL, seq_state=state, cm_pend_mu=FIR_MU, cm_pend_format=fmt,
                   cm_pend_taps=ntaps)
        if 2 <= clock < 2 + beats:
            rec.update(mi_valid=1, mi_tag=int(clock == 2), mi_reg_valid=1)
            for bus in ("xi", "xq", "yi", "yq"):
                rec[f"mi_{bus}"] = fxp.pack(rng.integers(-1400, 1400, p), 12)
                rec[f"mi_reg_{bus}"] = fxp.pack(rng.integers(-1400, 1400, (lanes, ntaps)), 12)
        records.append(rec)
    run(model, records)
    return writes


@pytest.mark.parametrize("p, ntaps", [(4, 15), (8, 15), (16, 7), (64, 15)])
@pytest.mark.parametrize("state, fmt, mode", [(adapt.SEQ_CMA, adapt.QAM16, adapt.MODE_CMA),
                                              (adapt.SEQ_RDE, adapt.QAM16, adapt.MODE_RDE),
                                              (adapt.SEQ_FOE, adapt.QAM16, adapt.MODE_RDE),
                                              (adapt.SEQ_RDE, adapt.QPSK, adapt.MODE_CMA)],
                         ids=["cma", "rde", "rde-in-foe", "qpsk-in-rde"])
def test_fir_step_shift_by_mode_and_p(p, ntaps, state, fmt, mode, monkeypatch):
    """s = m + a8 + b - 2 - r, with r = 1 for the RDE mode above P = 8 only (a QPSK beat in RDE takes CMA).

    Above P = 8 the FIR takes the decision error in RDE, so there the blind beats write nothing.
    """
    beats = 6
    writes = fir_run(p, ntaps, state, fmt, monkeypatch, beats)
    if p > 8 and state == adapt.SEQ_RDE:
        assert not writes, "a blind error entered the FIR in RDE above P = 8"
        return
    assert len(writes) == beats, "every beat is a block of one"
    a8 = max(min(p, 16).bit_length() - 1, 3)
    r = int(p > 8 and mode == adapt.MODE_RDE)
    shift = STEP_FIELD[mode] + a8 + 0 - 2 - r
    print(f"P={p} S={state} format={fmt}: FIR step shift {shift}")
    for number, ((acc_re, acc_im), (sum_re, sum_im), (new_re, new_im)) in enumerate(writes):
        assert np.any(sum_re) and np.any(sum_im)
        for acc, total, new in ((acc_re, sum_re, new_re), (acc_im, sum_im, new_im)):
            want = np.clip(acc + own_rnd(total, shift), -TOP24 - 1, TOP24)
            assert np.array_equal(new, want), f"block {number}"
            # one shift more or less would give other accumulators
            assert not np.array_equal(new, np.clip(acc + own_rnd(total, shift + 1), -TOP24 - 1, TOP24))


def test_rde_boost():
    for p in (4, 8, 16, 32, 64):
        for mode in (adapt.MODE_NONE, adapt.MODE_CMA, adapt.MODE_RDE, adapt.MODE_DD):
            assert adapt.rde_boost(p, mode) == int(p > 8 and mode == adapt.MODE_RDE), (p, mode)


# rotation loop only: FIR and centering off, so G stays at its reset value. The beats have equal X and Y
# power, so the tracker step is zero and M stays the identity with TRK_EN on as well.
RATE_CTRL = 0x1004_0020
RATE_CTRL_TRK = RATE_CTRL | 1 << adapt.ADAPT_TRK_EN
FIRST_BEAT = 2


def rate_run(p, ntaps, clocks, events, monkeypatch, states=lambda clock: adapt.SEQ_CMA, level=2000,
             control=lambda clock: RATE_CTRL_TRK, reverse=None):
    """Drive a beat with a constant rotation gradient in every clock, with events {clock: fields}.

    states(clock) and control(clock) are the seq_state and ADAPT_CTRL inputs
    of each clock and level the in-phase amplitude of the output symbols.
    From clock reverse on, the centre regressors change sign, which reverses
    the gradient. Returns the rate sums after every clock and, per beat
    clock, the gradient, the rate terms and the terms p2 and q2 that its
    rotation step used.
    """
    model = adapt.AdaptModel(p, ntaps)
    lanes = min(p, 16)
    centre = (ntaps - 1) // 2

    def beat(sign):
        reg_xi = np.zeros((lanes, ntaps), dtype=np.int64)
        reg_yq = np.zeros((lanes, ntaps), dtype=np.int64)
        reg_xi[:, centre] = sign * 2047
        reg_yq[:, centre] = sign * 2047
        return {"mi_xi": fxp.pack(np.full(p, level), 12), "mi_xq": 0, "mi_yi": fxp.pack(np.full(p, level), 12),
                "mi_yq": 0, "mi_reg_xi": fxp.pack(reg_xi, 12), "mi_reg_xq": 0, "mi_reg_yi": 0,
                "mi_reg_yq": fxp.pack(reg_yq, 12)}

    forward, backward = beat(1), beat(-1)
    used = {}
    real = adapt.rotation_gradient

    def spy(*args):
        gradient, terms = real(*args)
        used[model.time - 12] = (gradient, tuple(args[-1]), terms)
        return gradient, terms

    monkeypatch.setattr(adapt, "rotation_gradient", spy)
    sums = []
    for clock in range(clocks):
        fields = backward if reverse is not None and clock >= reverse else forward
        rec = idle(cfg_ctrl=2, cfg_adapt_ctrl=control(clock), seq_state=states(clock),
                   mi_valid=int(clock >= FIRST_BEAT), mi_reg_valid=int(clock >= FIRST_BEAT), _clock=clock, **fields)
        rec.update(events.get(clock, {}))
        model.clock(rec)
        sums.append(tuple(int(v) for v in model.rate))
    return sums, used


def expected_sums(gradient, clocks, zero, blocked, weight=lambda clock: 2, made=lambda clock: True):
    """Rate sums after each clock: a write at b + 15 for the beat of clock b adds weight(b + 15) times the gradient.

    gradient(clock) gives the gradient of the beat written in that clock
    when it is not a constant, and made(clock) whether that beat drove the
    rotation loop.
    """
    sums = []
    value = (0, 0, 0)
    for clock in range(clocks):
        if clock in zero:
            value = (0, 0, 0)
        elif clock - 15 >= FIRST_BEAT and clock not in blocked and made(clock):
            step = gradient(clock) if callable(gradient) else gradient
            value = tuple(max(-VMAX, min(VMAX, v + weight(clock) * g)) for v, g in zip(value, step))
        sums.append(value)
    return sums


@pytest.mark.parametrize("p, ntaps", [(16, 7), (64, 15)])
def test_rate_sums_follow_the_rotation_writes(p, ntaps, monkeypatch):
    rot_off, adapt_off, reseed, restart, clocks = 300, 330, 350, 390, 430
    events = {rot_off: {"cfg_adapt_ctrl": RATE_CTRL_TRK & ~(1 << adapt.ADAPT_ROT_EN)},
              adapt_off: {"cfg_ctrl": 0},
              reseed: {"seq_reseed": 1},
              restart: {"seq_clear": 1}}
    sums, used = rate_run(p, ntaps, clocks, events, monkeypatch)
    gradients = {gradient for gradient, _, _ in used.values()}
    assert len(gradients) == 1
    gradient = gradients.pop()
    print(f"P={p}: gradient (gp, gq) of every beat {gradient}")
    assert min(abs(g) for g in gradient) > 16384, "the gradient reaches the clamp within the run"

    # a write and a clear in one clock (rot_off, adapt_off) leave zero; a reseed is carried out in the
    # clock after its request and its push is in flight for 14 clocks after that, and so is a restart,
    # which clears the sums in the clock it is carried out
    zero = {rot_off, adapt_off, restart + 1}
    blocked = set(range(reseed + 1, reseed + 16)) | set(range(restart + 1, restart + 16))
    want = expected_sums(gradient, clocks, zero, blocked)
    first = next(clock for clock, value in enumerate(sums) if any(value))
    limit = next(clock for clock, value in enumerate(sums) if VMAX in value or -VMAX in value)
    print(f"first rate sum write at clock {first}, clamp reached at clock {limit}")
    assert first == FIRST_BEAT + 15
    assert limit < rot_off and all(abs(v) == VMAX for v in sums[rot_off - 1])
    assert sums == want

    # the rate terms of a beat in clock b are rne_6 of the sums of clock b + 10 (after clock b + 9)
    for clock, (_, rate, _) in used.items():
        before = sums[clock + 9] if clock + 9 >= 0 else (0, 0, 0)
        assert rate == tuple(half_even(v, 6) for v in before), clock


@pytest.mark.parametrize("p, ntaps", [(16, 7), (64, 15)])
def test_reversed_gradient_moves_the_step_off_the_clamp(p, ntaps, monkeypatch):
    """After the sums reach the clamp, the first beat of the opposite gradient steps below the 16-bit limit."""
    reverse, clocks = 150, 200
    sums, used = rate_run(p, ntaps, clocks, {}, monkeypatch, level=1300, reverse=reverse)
    ahead = {gradient for clock, (gradient, _, _) in used.items() if clock < reverse}
    behind = {gradient for clock, (gradient, _, _) in used.items() if clock >= reverse}
    assert len(ahead) == 1 and len(behind) == 1
    ahead, behind = ahead.pop(), behind.pop()
    assert all(a * b < 0 for a, b in zip(ahead, behind)), "every part of the gradient reverses"
    clamped = tuple(VMAX if g > 0 else -VMAX for g in ahead)
    assert sums[reverse + 9] == clamped, "the sums sit at the clamp when the gradient reverses"

    # beats that read the clamped sums take rate terms of +/-32767, and their terms move by the new gradient
    for clock in range(reverse, reverse + 6):
        gradient, rate, terms = used[clock]
        assert rate == tuple(v // 64 for v in clamped)
        assert terms == tuple(r + g for r, g in zip(rate, gradient)), clock
        assert all(abs(t) < 32767 - 16384 for t in terms), "the step leaves its limit at once"
    print(f"P={p}: gradient {ahead} reversed to {behind}, terms at the clamp {used[reverse][2]}")

    # the first write of the reversed gradient takes the sums off the clamp
    want = expected_sums(lambda clock: ahead if clock - 15 < reverse else behind, clocks, set(), set())
    assert sums == want
    assert sums[reverse + 15] == tuple(c + 2 * g for c, g in zip(clamped, behind))


BLIND_STATES = (adapt.SEQ_CMA, adapt.SEQ_FRAME, adapt.SEQ_FOE, adapt.SEQ_CPR, adapt.SEQ_RDE)
TRACKER_STATES = BLIND_STATES + (adapt.SEQ_DD, adapt.SEQ_LOCKED)
# seq_state input from each clock on: every tracker state, with a move back to the blind states from LOCKED,
# and CTRL.SEQ_EN cleared from LOCKED (IDLE, then WAIT) while beats are in flight
STATE_PLAN = ((0, adapt.SEQ_CMA), (40, adapt.SEQ_FRAME), (63, adapt.SEQ_FOE), (81, adapt.SEQ_CPR),
              (100, adapt.SEQ_RDE), (121, adapt.SEQ_DD), (150, adapt.SEQ_LOCKED), (190, adapt.SEQ_FRAME),
              (214, adapt.SEQ_RDE), (235, adapt.SEQ_DD), (252, adapt.SEQ_RDE), (270, adapt.SEQ_LOCKED),
              (290, adapt.SEQ_IDLE), (296, adapt.SEQ_WAIT), (320, adapt.SEQ_CMA))


def planned_state(clock):
    return [state for start, state in STATE_PLAN if start <= clock][-1]


def driven(clock):
    """The write at the end of clock c is of the beat of clock c - 15, which drove the loop if its S was CMA to LOCKED."""
    return planned_state(clock - 16) in TRACKER_STATES


@pytest.mark.parametrize("tracker", [1, 0], ids=["trk-on", "trk-off"])
@pytest.mark.parametrize("p, ntaps", [(16, 7), (64, 15)])
def test_rate_weight_follows_the_state_of_the_write_clock(p, ntaps, tracker, monkeypatch):
    """n is 2 with TRK_EN high and S neither DD nor LOCKED, IDLE and WAIT included, with the S of the write clock.

    S is the registered seq_state, so the write at the end of clock c takes
    the seq_state input of clock c - 1. With TRK_EN low n is 1 in every state.
    """
    clocks = 360
    control = RATE_CTRL_TRK if tracker else RATE_CTRL
    sums, used = rate_run(p, ntaps, clocks, {}, monkeypatch, states=planned_state, level=1000,
                          control=lambda clock: control)
    gradients = {gradient for gradient, _, _ in used.values()}
    assert len(gradients) == 1
    gradient = gradients.pop()
    assert all(gradient), "every part of the gradient is nonzero"

    def rule(states, on):
        return lambda c: 2 if on and states(c) not in (adapt.SEQ_DD, adapt.SEQ_LOCKED) else 1

    want = expected_sums(gradient, clocks, set(), set(), rule(lambda c: planned_state(c - 1), tracker), driven)
    assert max(abs(v) for value in want for v in value) < VMAX, "the sums stay inside the clamp"
    idle_writes = [c for c in range(FIRST_BEAT + 15, clocks) if driven(c) and planned_state(c - 1) in (adapt.SEQ_IDLE, adapt.SEQ_WAIT)]
    print(f"P={p} TRK_EN={tracker}: gradient {gradient}, writes in IDLE or WAIT at clocks "
          f"{idle_writes[0]} to {idle_writes[-1]}, sums at the end {sums[-1]}")
    assert {planned_state(c - 1) for c in idle_writes} == {adapt.SEQ_IDLE, adapt.SEQ_WAIT}

    # the rule must tell the S of the write clock from the S one clock either side and from that of the beat,
    # IDLE and WAIT from DD and LOCKED, and the tracker enable from its opposite
    if tracker:
        others = [rule(lambda c: planned_state(c), 1), rule(lambda c: planned_state(c - 2), 1),
                  rule(lambda c: planned_state(c - 16), 1), rule(lambda c: planned_state(c - 1), 0),
                  lambda c: 2 if planned_state(c - 1) in BLIND_STATES else 1]
    else:
        others = [rule(lambda c: planned_state(c - 1), 1)]
    for other in others:
        assert want != expected_sums(gradient, clocks, set(), set(), other, driven)
    for clock, (value, expected) in enumerate(zip(sums, want)):
        assert value == expected, f"clock {clock}: sums {value}, expected {expected} (S {planned_state(clock - 1)})"


# ADAPT_CTRL.TRK_EN low in these clocks of a run in CMA
TRACKER_OFF = set(range(60, 80)) | {100} | {130, 131} | set(range(150, 152))


@pytest.mark.parametrize("p, ntaps", [(16, 7), (64, 15)])
def test_rate_weight_takes_the_tracker_enable_of_the_write_clock(p, ntaps, monkeypatch):
    clocks = 170

    def control(clock):
        return RATE_CTRL if clock in TRACKER_OFF else RATE_CTRL_TRK

    sums, used = rate_run(p, ntaps, clocks, {}, monkeypatch, level=1000, control=control)
    gradient = {gradient for gradient, _, _ in used.values()}.pop()
    want = expected_sums(gradient, clocks, set(), set(), lambda c: 1 if c in TRACKER_OFF else 2)
    assert max(abs(v) for value in want for v in value) < VMAX, "the sums stay inside the clamp"
    for shift in (-1, 1, -15):
        assert want != expected_sums(gradient, clocks, set(), set(),
                                     lambda c, shift=shift: 1 if c + shift in TRACKER_OFF else 2)
    print(f"P={p}: gradient {gradient}, sums at the end {sums[-1]}")
    assert sums == want


def test_no_rate_path_up_to_p8(monkeypatch):
    sums, used = rate_run(8, 15, 120, {}, monkeypatch)
    assert not any(any(value) for value in sums)
    assert used and all(rate == (0, 0, 0) for _, rate, _ in used.values())


def rotation_tracking(rng, rate_path, speed, beats, mu=4, lanes=16):
    """Closed rotation loop on QPSK under a constant SOP rate; crosstalk of the last 1000 beats in dB.

    The rate terms read the sums of five beats before, as the model does
    with one beat per clock. The step is applied at once, without the
    loop delay of the unit.
    """
    lanes_log2 = lanes.bit_length() - 1
    identity_re, zero = np.array([16384, 0, 0, 16384], dtype=np.int64), np.zeros(4, dtype=np.int64)
    acc_re, acc_im = unit_form()
    sums = [np.zeros(3, dtype=np.int64)] * 6
    crosstalk = []
    for b in range(beats):
        angle = 0.3 + speed * b
        u = np.array([[np.cos(angle), -np.sin(angle) * np.exp(-0.7j)],
                      [np.sin(angle) * np.exp(0.7j), np.cos(angle)]])
        r = form_matrix(acc_re, acc_im)
        rotated = r @ u @ np.stack([qpsk(rng, lanes), qpsk(rng, lanes)])
        ex = adapt.blind_error(*to_fixed(rotated[0]), adapt.MODE_CMA, adapt.QPSK)[:2]
        ey = adapt.blind_error(*to_fixed(rotated[1]), adapt.MODE_CMA, adapt.QPSK)[:2]
        rate = adapt.rate_terms(sums[-6]) if rate_path else None
        gradient, terms = adapt.rotation_gradient(ex, ey, to_fixed(rotated[0]), to_fixed(rotated[1]),
                                                  identity_re, zero, lanes_log2, rate)
        step = adapt.rotation_apply(terms, *adapt.views(acc_re, acc_im))
        correction = adapt.renormalization(*adapt.views(acc_re, acc_im))
        acc_re, acc_im = adapt.matrix_write(acc_re, acc_im, *step, mu + 7, correction)
        if rate_path:
            sums.append(adapt.rate_sum(sums[-1], gradient))
        total = r @ u
        crosstalk.append((abs(total[0, 1]) ** 2 + abs(total[1, 0]) ** 2)
                         / (abs(total[0, 0]) ** 2 + abs(total[1, 1]) ** 2))
    return 10 * np.log10(np.mean(crosstalk[-1000:])), r


def test_rate_path_follows_a_constant_rotation_rate():
    speed = 3e-4
    first, _ = rotation_tracking(np.random.default_rng(RNG_SEED + 8), False, speed, 4000)
    second, r = rotation_tracking(np.random.default_rng(RNG_SEED + 8), True, speed, 4000)
    det = np.linalg.det(r)
    print(f"rotation of {speed} rad per beat: crosstalk {first:.1f} dB first order, {second:.1f} dB with the rate path")
    assert second < first - 15, "the rate path removes the lag of the first-order loop"
    assert second < -60
    assert abs(abs(det) - 1) < 0.005 and abs(np.angle(det)) < 1e-3
