"""cpr model: phase search, quadrant resolution, lock and slip correction in the hold."""

import numpy as np
import pytest

from model_drive import bus_fields, run
from zmdv import framing
from zmdv.model import cpr, frame, fxp

CPR_STATE = 5


def transmit(p, beats, fmt, rng):
    """Frame-aligned symbols (complex, unit 1024) and tags of both polarizations."""
    symbols = np.zeros((2, beats * p), dtype=complex)
    tags = []
    for beat in range(beats):
        index = beat % (fxp.SF_LEN // p)
        tag = frame.frame_tag(p, 0, index, fxp.SEED_X, fxp.SEED_Y)
        tags.append(tag)
        for pol, seed in enumerate((fxp.SEED_X, fxp.SEED_Y)):
            re, im, is_ref = frame.reference_symbols(seed, fmt, index * p, p)
            nbits = 4 if fmt else 2
            data = framing.map_bits(rng.integers(0, 2, (p, nbits)), fmt) * 1024
            symbols[pol, beat * p: (beat + 1) * p] = np.where(is_ref, re + 1j * im, data)
    return symbols, tags


def receive(symbols, phase, noise, rng):
    rx = symbols * np.exp(1j * phase) + noise * (rng.normal(size=symbols.shape) + 1j * rng.normal(size=symbols.shape))
    return np.clip(np.round(rx.real), -2048, 2047).astype(np.int64), np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)


def records_for(p, rx, tags, fmt, quad_at, quad, nphases=32):
    records = []
    for beat, tag in enumerate(tags):
        lanes = slice(beat * p, (beat + 1) * p)
        data = np.stack([rx[0][0, lanes], rx[1][0, lanes], rx[0][1, lanes], rx[1][1, lanes]])
        rec = {"fo_valid": 1, "fo_tag": tag.encode(p), "cm_pend_format": fmt, "cm_pend_nphase": nphases,
               "sy_quad_x": quad, "sy_quad_y": quad, "sy_quad_valid": int(beat == quad_at),
               "cfg_cpr_ctrl": 0x0204, "seq_state": CPR_STATE, "seq_clear": 0}
        if beat == 0:
            rec["fo_tag"] = frame.Tag(**{**tag.fields(), "token": 1}).encode(p)
        rec.update(bus_fields("fo", data))
        records.append(rec)
    return records


def decisions(events, fmt):
    out = np.concatenate([np.stack([e[b] for b in frame.BUS_NAMES]) for e in events], axis=1)
    x = (out[0] + 1j * out[1]) / 1024
    y = (out[2] + 1j * out[3]) / 1024
    return framing.slice_bits(x, fmt), framing.slice_bits(y, fmt)


@pytest.mark.parametrize("fmt, noise", [
    (frame.FMT_QPSK, 60.0),
    (frame.FMT_16QAM, 25.0),
])
def test_resolve_lock_and_correct_a_slip(fmt, noise):
    p = 8
    rng = np.random.default_rng(fmt + 7)
    beats = 200
    symbols, tags = transmit(p, beats, fmt, rng)
    phase = np.full(beats * p, 0.3 + np.pi / 2)
    # A step of 0.7 quarter turn unwraps the wrong way: a cycle slip that the next pilot finds.
    slip_at = 90 * p + 21
    phase[slip_at:] += 0.7 * np.pi / 2
    rx = receive(symbols, phase, noise, rng)
    model = run(cpr.CprModel(p), records_for(p, rx, tags, fmt, quad_at=20, quad=1))
    events = model.expect["stream"]
    print(f"format {fmt}: {len(events)} beats out, lock events {model.expect['lock']}, slips {model.slips}")
    assert len(events) == beats - model.look - model.hold_len
    assert model.lock == 1 and model.slips == 2
    sent_x = framing.slice_bits(symbols[0] / 1024, fmt)
    sent_y = framing.slice_bits(symbols[1] / 1024, fmt)
    got_x, got_y = decisions(events, fmt)
    # The window straddles the step for N = 4 symbols on each side.
    keep = np.ones(len(got_x), dtype=bool)
    keep[: 40 * p] = False
    keep[slip_at - 4: slip_at + 5] = False
    errors = int(np.sum((got_x != sent_x[: len(got_x)])[keep]) + np.sum((got_y != sent_y[: len(got_y)])[keep]))
    print(f"bit errors after resolution, outside the step: {errors}")
    assert errors == 0


def test_phase_search_estimate():
    p = 8
    rng = np.random.default_rng(2)
    symbols, tags = transmit(p, 20, frame.FMT_QPSK, rng)
    for offset in (0.0, 0.2, 0.7, 1.3):
        rx = receive(symbols, np.full(symbols.shape[1], offset), 0.0, rng)
        recs = records_for(p, rx, tags, frame.FMT_QPSK, quad_at=-1, quad=0)
        model = run(cpr.CprModel(p), [dict(r, seq_state=0) for r in recs])
        out = np.concatenate([np.stack([e[b] for b in frame.BUS_NAMES]) for e in model.expect["stream"]], axis=1)
        residual = np.angle((out[0] + 1j * out[1]) / symbols[0, : out.shape[1]])
        step = np.pi / 2 / 32
        folded = (residual + np.pi / 4) % (np.pi / 2) - np.pi / 4
        print(f"offset {offset:.2f} rad: residual within {np.max(np.abs(folded)):.3f} rad of a quarter turn")
        assert np.max(np.abs(folded)) <= step / 2 + 0.01


def test_subset_of_test_phases():
    sums = np.arange(32)[::-1].reshape(1, 32, 1)
    subset = (np.arange(32) * 16) % 32 == 0
    masked = np.where(subset[None, :, None], sums, 1 << 40)
    assert masked.argmin(axis=1)[0, 0] == 30
    assert cpr.quad_of_signs(1, 0) == 1 and cpr.quad_of_signs(0, 1) == 3
    re, im = cpr.rotate_quarters(np.array([-2048]), np.array([5]), 2)
    assert re[0] == 2047 and im[0] == -5


# beats sent before the superframe boundary, and the interval from the last
# pilot of a superframe to the first pilot after the next training
BEFORE_BOUNDARY = 150
LAST_PILOT = fxp.SF_LEN - fxp.BLK_LEN
NEXT_PILOT = fxp.SF_LEN + fxp.TRN_LEN


def transmit_across(p, beats, rng, corrupt):
    """QPSK symbols and tags from BEFORE_BOUNDARY beats before the end of superframe 0.

    With corrupt set, the 64 training symbols of superframe 1 on both
    polarizations are random corners, and the tags keep the real references.
    """
    sf_beats = fxp.SF_LEN // p
    first = sf_beats - BEFORE_BOUNDARY
    symbols = np.zeros((2, beats * p), dtype=complex)
    tags = []
    for beat in range(beats):
        sf, index = divmod(first + beat, sf_beats)
        tags.append(frame.frame_tag(p, sf, index, fxp.SEED_X, fxp.SEED_Y))
        for pol, seed in enumerate((fxp.SEED_X, fxp.SEED_Y)):
            re, im, is_ref = frame.reference_symbols(seed, frame.FMT_QPSK, index * p, p)
            data = framing.map_bits(rng.integers(0, 2, (p, 2)), frame.FMT_QPSK) * 1024
            values = np.where(is_ref, re + 1j * im, data)
            if corrupt and sf == 1 and index * p < fxp.TRN_LEN:
                values = framing.map_bits(rng.integers(0, 2, (p, 2)), frame.FMT_QPSK) * 1024
            symbols[pol, beat * p: (beat + 1) * p] = values
    return symbols, tags, first * p


# noise and corner seeds, fixed before any run
TRAINING_CASES = [(True, None, seed) for seed in range(41, 49)] + [
    (False, LAST_PILOT + 30, 43),
    (False, fxp.SF_LEN + 30, 43),
    (True, LAST_PILOT + 30, 41),
]


@pytest.mark.parametrize("corrupt, step_at, seed", TRAINING_CASES)
def test_training_while_locked(corrupt, step_at, seed):
    """While locked a training turns no symbol, and the pilot after it closes the 128-symbol interval.

    A training of random corners leaves every symbol around it right, with
    no slip and no uncorrectable error. A quarter-turn slip between the last
    pilot of a superframe and the first pilot after the next training, in
    the data or in the training, is corrected at that pilot on every
    symbol after the step.
    """
    p = 8
    rng = np.random.default_rng(seed)
    beats = BEFORE_BOUNDARY + 120
    symbols, tags, first = transmit_across(p, beats, rng, corrupt)
    phase = np.full(beats * p, 0.3 + np.pi / 2)
    if step_at is not None:
        phase[step_at - first:] += 0.7 * np.pi / 2
    rx = receive(symbols, phase, 60.0, rng)
    model = run(cpr.CprModel(p), records_for(p, rx, tags, frame.FMT_QPSK, quad_at=20, quad=1))
    events = model.expect["stream"]
    print(f"seed {seed}, corrupted training {corrupt}, step at {step_at}: {len(events)} beats out, "
          f"lock events {model.expect['lock']}, slips {model.slips}, uncorrectable {model.uncorr}")
    assert len(events) == beats - model.look - model.hold_len
    assert [e["lock"] for e in model.expect["lock"]] == [0, 1], "the lock did not hold"
    assert model.uncorr == 0 and not model.expect["uncorrectable"]
    assert model.slips == (0 if step_at is None else 2)

    # every symbol from 500 before the last pilot on, but the training and the step window
    got_x, got_y = decisions(events, frame.FMT_QPSK)
    sent_x = framing.slice_bits(symbols[0] / 1024, frame.FMT_QPSK)[: len(got_x)]
    sent_y = framing.slice_bits(symbols[1] / 1024, frame.FMT_QPSK)[: len(got_y)]
    keep = np.zeros(len(got_x), dtype=bool)
    keep[LAST_PILOT - 500 - first:] = True
    keep[fxp.SF_LEN - first: fxp.SF_LEN + fxp.TRN_LEN - first] = False
    if step_at is not None:
        keep[step_at - first - 4: step_at - first + 5] = False
    wrong = np.any(got_x != sent_x, axis=1) | np.any(got_y != sent_y, axis=1)
    positions = np.flatnonzero(wrong & keep) + first
    print(f"wrong symbols: {positions.size}, superframe positions {positions[:8].tolist()}")
    assert positions.size == 0
    assert NEXT_PILOT - first < len(got_x), "the first pilot after the training did not leave"
