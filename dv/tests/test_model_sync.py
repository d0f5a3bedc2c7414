"""sync model: detection, alignment, rebase, tags and the training check."""

import numpy as np
import pytest

from model_drive import bus_fields
from zmdv.model import frame, fxp, sync

CTRL = 0x3003_0C00


def superframes(p, count, offset, freq, rng, swap=False, noise=20.0, qam=False):
    """Received symbols of both polarizations, superframe 0 starting at `offset`.

    The training and pilots are QPSK. The data are QPSK at level 724, or
    16QAM at levels 324 and 972 with the references at the corners.
    """
    total = offset + count * fxp.SF_LEN + 4 * p
    n = np.arange(total) - offset
    pos = n % fxp.SF_LEN
    out = []
    for seed in (fxp.SEED_X, fxp.SEED_Y):
        signs, is_ref = frame.reference_signs(seed)
        data_signs = rng.integers(0, 2, (total, 2))
        sign = np.where(is_ref[pos][:, None], signs[pos], data_signs)
        sym = (1 - 2 * sign[:, 0]) + 1j * (1 - 2 * sign[:, 1])
        sym[n < 0] = (1 - 2 * data_signs[n < 0, 0]) + 1j * (1 - 2 * data_signs[n < 0, 1])
        if qam:
            levels = np.array([-972, -324, 324, 972]) / 724
            data = levels[rng.integers(0, 4, total)] + 1j * levels[rng.integers(0, 4, total)]
            sym = np.where(is_ref[pos], sym * 972 / 724, data)
        out.append(sym)
    if swap:
        out.reverse()
    rot = np.exp(2j * np.pi * freq * np.arange(total))
    result = []
    for sym in out:
        value = 724 * sym * rot + noise * (rng.normal(size=total) + 1j * rng.normal(size=total))
        result.append(np.clip(np.round(value.real), -2048, 2047).astype(np.int64))
        result.append(np.clip(np.round(value.imag), -2048, 2047).astype(np.int64))
    return np.stack(result)


def drive(p, symbols, beats, seq=3, respond=True, settle=16):
    """Feed aligned beats to the model, answering a shift request as mimo would.

    The sequencer enters `seq` after `settle` beats, so the correlator
    history is full when the search starts.
    """
    model = sync.SyncModel(p)
    shift = 0
    pending = None
    answered = 0
    start = 0
    for clock in range(beats):
        rec = {"mi_valid": 1, "mi_tag": 0, "mi_shift": shift, "cp_valid": 0, "cp_tag": 0,
               "cfg_sync_ctrl": CTRL, "cfg_sync_seed_x": fxp.SEED_X, "cfg_sync_seed_y": fxp.SEED_Y,
               "seq_state": seq if clock >= settle else 2, "seq_clear": 0, "_clock": clock}
        if pending is not None and respond:
            shift, pending = pending, None
            rec["mi_tag"] = 1 << frame.TAG_MARK
            rec["mi_shift"] = shift
        first = start + clock * p + shift
        rec.update(bus_fields("mi", symbols[:, first: first + p]))
        rec.update(bus_fields("cp", np.zeros((4, p), dtype=np.int64)))
        model.clock(rec)
        if len(model.expect["shift"]) > answered:
            answered = len(model.expect["shift"])
            pending = model.expect["shift"][-1]["shift"]
    return model


@pytest.mark.parametrize("p, offset, freq", [(8, 29, 0.05), (4, 101, -0.2), (16, 3, 0.12), (64, 200, 0.24)])
def test_detect_and_rebase(p, offset, freq):
    rng = np.random.default_rng(offset)
    symbols = superframes(p, 2, offset, freq, rng)
    beats = (offset + fxp.SF_LEN + 3 * fxp.TRN_LEN) // p + 24
    model = drive(p, symbols, beats)
    assert len(model.expect["corr"]) == 1, "exactly one detection"
    corr = model.expect["corr"][0]
    angle = np.angle(fxp.sfield(corr["corr_re"], 0, 32) + 1j * fxp.sfield(corr["corr_im"], 0, 32)) / (2 * np.pi)
    shift = model.expect["shift"][0]["shift"]
    print(f"P={p}: offset {offset}, shift {shift}, angle {angle:.4f} turn for {freq} Rs")
    assert shift == offset % p
    assert abs(angle - freq) < 0.01
    assert len(model.expect["rebase"]) == 1 and model.found
    # after the rebase the beat index names the superframe position of lane 0
    events = model.expect["stream"]
    marked = [k for k, e in enumerate(events) if e["mark"]]
    assert len(marked) == 1
    for clock in range(marked[0], len(events)):
        lane0 = clock * p + shift - offset
        assert events[clock]["beat"] * p == lane0 % fxp.SF_LEN
    before = events[marked[0] - 1]["beat"]
    assert before == (marked[0] - 1) % (fxp.SF_LEN // p)


def test_no_false_detection_on_16qam_data():
    # 16QAM data after the equalizer reach a ratio of about 0.46 within a
    # superframe, and passed the old threshold of 0.5 once at the top level
    # (seed 1602). These synthetic symbols do not reach 0.5, so the case
    # checks detection at the reset threshold rather than that false alarm.
    p = 8
    offset = 3 * fxp.SF_LEN // 4
    rng = np.random.default_rng(1602)
    symbols = superframes(p, 2, offset, 0.05, rng, noise=90.0, qam=True)
    model = drive(p, symbols, (offset + 3 * fxp.TRN_LEN) // p + 20)
    assert len(model.expect["corr"]) == 1, "exactly one detection"
    assert not model.expect["swap"], "a detection on the crossed references"
    assert model.expect["shift"][0]["shift"] == offset % p


def test_no_detection_near_zero():
    # A few LSB of DC that steps every 40 symbols, as the chain leaves on an
    # all-zero ADC input. The floor of the differential turns each step into
    # a unit term, and a candidate with only such terms reaches a ratio of 1.
    p = 8
    rng = np.random.default_rng(5)
    count = 300 * p + 64
    symbols = np.repeat(rng.integers(-6, 3, (4, count // 40 + 1)), 40, axis=1)[:, :count]
    model = drive(p, symbols, 280)
    assert not model.expect["corr"] and not model.expect["shift"], "detection on a near-zero input"


def test_crossed_references_order_a_swap():
    p = 8
    rng = np.random.default_rng(9)
    symbols = superframes(p, 2, 40, 0.03, rng, swap=True)
    model = drive(p, symbols, (40 + fxp.SF_LEN + 3 * fxp.TRN_LEN) // p + 40)
    assert len(model.expect["swap"]) == 1
    assert model.state == sync.SWAP


def test_no_search_outside_frame_state():
    p = 8
    rng = np.random.default_rng(2)
    symbols = superframes(p, 1, 40, 0.0, rng)
    model = drive(p, symbols, 40, seq=2)
    assert not model.expect["corr"] and not model.expect["shift"]
    beats = [e["beat"] for e in model.expect["stream"]]
    assert beats == list(range(40))


@pytest.mark.parametrize("rotation", [0, 1, 3])
def test_training_check(rotation):
    p = 8
    model = sync.SyncModel(p)
    model.found = 1
    signs, _ = frame.reference_signs(fxp.SEED_X)
    signs_y, _ = frame.reference_signs(fxp.SEED_Y)
    for beat in range(10):
        tag = frame.frame_tag(p, 1, beat, fxp.SEED_X, fxp.SEED_Y)
        lanes = beat * p + np.arange(p)
        data = []
        for s in (signs, signs_y):
            sym = ((1 - 2 * s[lanes, 0]) + 1j * (1 - 2 * s[lanes, 1])) * 724 * (1j) ** rotation
            data += [np.round(sym.real).astype(np.int64), np.round(sym.imag).astype(np.int64)]
        rec = {"mi_valid": 0, "mi_tag": 0, "mi_shift": 0, "cp_valid": 1, "cp_tag": tag.encode(p),
               "cfg_sync_ctrl": CTRL, "cfg_sync_seed_x": fxp.SEED_X, "cfg_sync_seed_y": fxp.SEED_Y,
               "seq_state": 4, "seq_clear": 0, "_clock": beat}
        rec.update(bus_fields("cp", np.stack(data)))
        rec.update(bus_fields("mi", np.zeros((4, p), dtype=np.int64)))
        model.clock(rec)
    assert model.expect["check"] == [{"ok": 1, "miss": 0}]
    assert model.expect["quad"] == [{"quad_x": rotation, "quad_y": rotation}]


@pytest.mark.parametrize("dr, di, code", [
    (63, 0, (3, 0)), (-63, 5, (-3, 0)), (0, -40, (0, -3)),
    (21, 10, (3, 0)), (20, 10, (2, 2)), (-10, 21, (0, 3)), (-10, -20, (-2, -2)),
    (40, -38, (2, -2)), (0, 0, (2, 2)), (0, -1, (0, -3)), (-1, 0, (-3, 0)),
])
def test_differential_codes(dr, di, code):
    # 2 lo < hi picks an axis, so (20, 10) sits on the diagonal side of the edge
    code_r, code_i = sync.codes(np.array([dr]), np.array([di]))
    assert (int(code_r[0]), int(code_i[0])) == code


def test_codes_turn_with_the_differential():
    # a quarter turn of a differential off the decision edges turns its code alike
    rng = np.random.default_rng(8)
    dr, di = rng.integers(-512, 513, (2, 4000))
    off_edge = (2 * np.minimum(abs(dr), abs(di)) != np.maximum(abs(dr), abs(di))) & (dr != 0) & (di != 0)
    code_r, code_i = sync.codes(dr, di)
    for step in range(4):
        rr, ri = sync.rotate_quarter(dr, di, step)
        turned_r, turned_i = sync.codes(rr, ri)
        want_r, want_i = sync.rotate_quarter(code_r, code_i, step)
        assert np.array_equal(turned_r[off_edge], want_r[off_edge])
        assert np.array_equal(turned_i[off_edge], want_i[off_edge])
    assert np.all(sync.mag(code_r, code_i) == sync.CODE_MAG)


def exact_sum(i, q, first, seed):
    """C of the window whose training symbol 0 is at `first`, from the symbols and the LFSR."""
    signs, _ = frame.reference_signs(seed)
    quad = [{(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}[(int(s[0]), int(s[1]))] for s in signs[:64]]
    total = 0j
    for k in range(1, 64):
        n = first + k
        a, b = complex(i[n] >> 4, q[n] >> 4), complex(i[n - 1] >> 4, q[n - 1] >> 4)
        prod = a * b.conjugate()
        d = complex(int(prod.real) >> 6, int(prod.imag) >> 6)
        total += d * (-1j) ** ((quad[k] - quad[k - 1]) % 4)
    return total


def test_winner_by_coarse_statistic():
    # Both outputs carry a clean training at the same position, X at 40 % of
    # the Y level. Their coarse sums tie, so XX wins by the pair order though
    # YY has the larger full precision sum, and the reported sum is that of XX.
    p = 8
    offset = 3 * fxp.SF_LEN // 4 + 5
    rng = np.random.default_rng(12)
    symbols = superframes(p, 2, offset, 0.07, rng, noise=4.0)
    symbols[:2] = np.round(symbols[:2] * 0.4).astype(np.int64)
    model = drive(p, symbols, (offset + 3 * fxp.TRN_LEN) // p + 30)
    assert len(model.expect["corr"]) == 1, "exactly one detection"
    corr = model.expect["corr"][0]
    seen = complex(fxp.sfield(corr["corr_re"], 0, 32), fxp.sfield(corr["corr_im"], 0, 32))
    c_xx = exact_sum(symbols[0], symbols[1], offset, fxp.SEED_X)
    c_yy = exact_sum(symbols[2], symbols[3], offset, fxp.SEED_Y)
    print(f"C of XX {c_xx}, of YY {c_yy}, reported {seen}")
    assert abs(c_yy) > 2 * abs(c_xx)
    assert seen == c_xx
    assert not model.expect["swap"] and model.expect["shift"][0]["shift"] == offset % p


def window_ratios(symbols, out, seed):
    """mag(Q)/189 of every window of one output against one reference."""
    q = symbols[2 * out: 2 * out + 2] >> 4
    prev = np.concatenate([np.zeros((2, 1), dtype=np.int64), q[:, :-1]], axis=1)
    dr = (q[0] * prev[0] + q[1] * prev[1]) >> 6
    di = (q[1] * prev[0] - q[0] * prev[1]) >> 6
    index = np.arange(1, dr.size - 64)[:, None] + np.arange(1, fxp.TRN_LEN)[None, :]
    code_r, code_i = sync.codes(dr[index], di[index])
    rot_r, rot_i = sync.rotate_quarter(code_r, code_i, sync.reference_steps(seed)[1:][None, :])
    return sync.mag(rot_r.sum(axis=1), rot_i.sum(axis=1)) / sync.CODE_NORM


@pytest.mark.parametrize("snr_db, qam, freqs, floor", [
    (20.0, False, (0.0, 1 / 16, 1 / 8, 0.24, -0.24), 0.95),
    (10.0, False, (0.0, 1 / 16, 1 / 8, 0.24, -0.24), 0.85),
    (8.0, False, (0.0, 1 / 16, 1 / 8, 0.24, -0.24), 0.8),
    (20.0, True, (0.05, 0.24, -0.24), 0.95),
])
def test_threshold_margins(snr_db, qam, freqs, floor):
    # The reset threshold of 0.75 must stay 0.1 below every training at
    # 10 dB and more, and 0.2 above every other window, on ten superframes
    # per offset.
    sigma = 724 / np.sqrt(10 ** (snr_db / 10))
    rng = np.random.default_rng(0)
    training, data = 9.0, 0.0
    for freq in freqs:
        for trial in range(10):
            offset = 300 + 7 * trial
            symbols = superframes(8, 1, offset, freq, rng, noise=sigma, qam=qam)
            for out, own in ((0, fxp.SEED_X), (1, fxp.SEED_Y)):
                for seed in (fxp.SEED_X, fxp.SEED_Y):
                    ratio = window_ratios(symbols, out, seed)
                    first = offset - 1
                    if seed == own:
                        training = min(training, ratio[first])
                    away = np.abs(np.arange(ratio.size) - first) > fxp.TRN_LEN - 1
                    data = max(data, ratio[away].max())
    print(f"{'16QAM' if qam else 'QPSK'} at {snr_db} dB: training {training:.3f} at least, data {data:.3f} at most")
    assert training > floor
    assert data < 0.55
