"""mimo model against a direct NumPy butterfly convolution, shift and token rules."""

import numpy as np
import pytest

from model_drive import bus_fields, gaps, run, stream_data
from zmdv.model import frame, fxp, mimo

BUILDS = [(8, 15), (4, 25), (16, 7), (64, 15)]


def quiet(p):
    return {"tr_sb": 0, "cm_pend_taps": 31, "sy_shift": 0, "sy_shift_req": 0,
            "ad_taps_load": 0, "ad_taps_mark": 0, "ad_trk_load": 0}


def taps_record(rec, re, im, mark=0):
    rec.update({"ad_taps_re": fxp.pack(re.reshape(-1), 16), "ad_taps_im": fxp.pack(im.reshape(-1), 16),
                "ad_taps_load": 1, "ad_taps_mark": mark})


def trk_record(rec, re, im):
    rec.update({"ad_trk_re": fxp.pack(re, 16), "ad_trk_im": fxp.pack(im, 16), "ad_trk_load": 1})


def expected_fir(stream, taps, trk, p, ntaps, beats, shift):
    """Symbols of every output beat from a NumPy convolution of the sample stream."""
    centre = (ntaps - 1) // 2
    x = stream[0] + 1j * stream[1]
    y = stream[2] + 1j * stream[3]
    pad = 4 * p * 4
    x = np.concatenate([np.zeros(pad), x, np.zeros(pad)])
    y = np.concatenate([np.zeros(pad), y, np.zeros(pad)])
    h = taps[0] + 1j * taps[1]
    out = []
    for n in range(beats):
        c = 2 * p * n + 2 * shift + 2 * np.arange(p) + pad
        idx = c[:, None] + centre - np.arange(ntaps)[None, :]
        fir = []
        for row in (0, 2):
            acc = (h[row][None, :] * x[idx] + h[row + 1][None, :] * y[idx]).sum(axis=1)
            fir.append(np.clip(np.floor(acc.real / 16384 + 0.5), -2048, 2047)
                       + 1j * np.clip(np.floor(acc.imag / 16384 + 0.5), -2048, 2047))
        m = trk[0] + 1j * trk[1]
        xo = m[0] * fir[0] + m[1] * fir[1]
        yo = m[2] * fir[0] + m[3] * fir[1]
        out.append([np.clip(np.floor(v / 16384 + 0.5), -2048, 2047) for v in (xo.real, xo.imag, yo.real, yo.imag)])
    return np.concatenate([np.stack(b) for b in out], axis=1)


@pytest.mark.parametrize("p, ntaps", BUILDS)
def test_fir_against_convolution(p, ntaps):
    rng = np.random.default_rng(p + ntaps)
    taps = rng.integers(-6000, 6000, (2, 4, ntaps))
    trk = rng.integers(-9000, 9000, (2, 4))
    records = [dict(quiet(p), tr_valid=0, **bus_fields("tr", np.zeros((4, 2 * p), dtype=np.int64)))]
    taps_record(records[0], taps[0], taps[1])
    trk_record(records[0], trk[0], trk[1])
    valid = gaps(rng, 50)
    valid[0] = False
    beats = []
    for is_valid in valid:
        data = rng.integers(-700, 700, (4, 2 * p))
        rec = dict(quiet(p), tr_valid=int(is_valid), **bus_fields("tr", data))
        records.append(rec)
        if is_valid:
            beats.append(data)
    model = run(mimo.MimoModel(p, ntaps), records)
    got = stream_data(model.expect["stream"])
    want = expected_fir(np.concatenate(beats, axis=1), taps, trk, p, ntaps, len(model.expect["stream"]), 0)
    print(f"P={p} NTAPS={ntaps}: {len(beats)} beats against a direct convolution")
    assert np.array_equal(got, want)
    reg = model.expect["reg"][5]["reg_xi"].reshape(min(p, 16), ntaps)
    assert reg.shape == (min(p, 16), ntaps)


def test_active_taps_and_shift():
    p, ntaps = 8, 15
    rng = np.random.default_rng(4)
    taps = rng.integers(-6000, 6000, (2, 4, ntaps))
    records = []
    beats = []
    for k in range(40):
        data = rng.integers(-700, 700, (4, 2 * p))
        rec = dict(quiet(p), tr_valid=1, **bus_fields("tr", data))
        if k == 0:
            taps_record(rec, taps[0], taps[1])
        if k == 10:
            rec.update({"sy_shift": 3, "sy_shift_req": 1})
        # the pending bank is stable from before the token until the commit is done
        if k >= 20:
            rec["cm_pend_taps"] = 7
        if k == 24:
            rec["tr_sb"] = frame.sideband(token=1, lane=3)
        records.append(rec)
        beats.append(data)
    model = run(mimo.MimoModel(p, ntaps), records)
    events = model.expect["stream"]
    marks = [k for k, e in enumerate(events) if e["mark"]]
    tokens = [k for k, e in enumerate(events) if e["token"]]
    # the request in clock 10 reaches the beat at the alignment stage, which entered in clock 5
    ahead = model.ahead
    assert marks == [5 - ahead]
    assert [e["shift"] for e in events[4 - ahead:7 - ahead]] == [0, 3, 3]
    # token beat 24 is evaluated on its own output beat, formed at beat 24 + D, with shift 3 = lane
    assert tokens == [24] and events[24]["moved"] == 0
    stream = np.concatenate(beats, axis=1)
    inactive = taps.copy()
    inactive[:, :, np.abs(np.arange(ntaps) - 7) > 3] = 0
    identity = np.array([[16384, 0, 0, 16384], [0, 0, 0, 0]])
    full = expected_fir(stream, taps, identity, p, ntaps, len(events), 3)
    short = expected_fir(stream, inactive, identity, p, ntaps, len(events), 3)
    got = stream_data(events)
    lanes = slice(tokens[0] * p, None)
    assert np.array_equal(got[:, lanes], short[:, lanes])
    assert np.array_equal(got[:, (6 - ahead) * p: tokens[0] * p], full[:, (6 - ahead) * p: tokens[0] * p])


@pytest.mark.parametrize("lane, placed, moved", [(3, 0, 0), (1, 0, 1), (5, 1, 1)])
def test_token_placement(lane, placed, moved):
    p = 8
    records = []
    for k in range(20):
        rec = dict(quiet(p), tr_valid=1, **bus_fields("tr", np.zeros((4, 2 * p), dtype=np.int64)))
        if k == 0:
            rec.update({"sy_shift": 3, "sy_shift_req": 1})
        if k == 8:
            rec["tr_sb"] = frame.sideband(token=1, lane=lane)
        records.append(rec)
    model = run(mimo.MimoModel(p), records)
    events = model.expect["stream"]
    tokens = [k for k, e in enumerate(events) if e["token"]]
    assert tokens == [8 + placed]
    assert events[tokens[0]]["moved"] == moved


# hxx and hyy start taps above P = 8, L(k) for k = 0, 1, 2, ...
START_TABLE = {7: (10534, 5130, -1421, -784), 15: (9838, 4790, -1327, -732, 670, 0, -178, 50)}


@pytest.mark.parametrize("p, ntaps", BUILDS)
def test_reset_taps_without_a_load(p, ntaps):
    centre = (ntaps - 1) // 2
    start = np.zeros(ntaps, dtype=np.int64)
    if p <= 8:
        start[centre] = 16384
    else:
        for k, value in enumerate(START_TABLE[min(ntaps, 15)]):
            start[centre + k] = start[centre - k] = value
    taps = np.zeros((2, 4, ntaps), dtype=np.int64)
    taps[0, 0] = taps[0, 3] = start
    identity = np.array([[16384, 0, 0, 16384], [0, 0, 0, 0]])
    rng = np.random.default_rng(40 + p)
    records = []
    beats = []
    for _ in range(30):
        data = rng.integers(-700, 700, (4, 2 * p))
        records.append(dict(quiet(p), tr_valid=1, **bus_fields("tr", data)))
        beats.append(data)
    model = run(mimo.MimoModel(p, ntaps), records)
    got = stream_data(model.expect["stream"])
    want = expected_fir(np.concatenate(beats, axis=1), taps, identity, p, ntaps, len(model.expect["stream"]), 0)
    print(f"P={p} NTAPS={ntaps}: {got.shape[1] // p} beats through the reset taps {start.tolist()}")
    assert np.array_equal(got, want)
    if p <= 8:
        sent = np.concatenate(beats, axis=1)[:, 0::2]
        assert np.array_equal(got, sent[:, : got.shape[1]]), "the unit tap passes each polarization unchanged"
