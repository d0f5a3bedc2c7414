"""cdeq model against NumPy transforms and a direct convolution."""

import numpy as np
import pytest

from model_drive import bus_fields, gaps, run, stream_data
from zmdv.model import cdeq, frame

IDLE_WINDOW = {"cd_win_req": 0, "cd_win_we": 0, "cd_win_addr": 0, "cd_win_wdata": 0, "cm_bank_lock": 0}


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_fft_against_numpy(p):
    n = 4 * p
    transform = cdeq.Transform(n)
    rng = np.random.default_rng(p)
    # Keep the input small enough that the inverse, run here without the halving
    # coefficient multiply, does not saturate.
    x = rng.integers(-500, 500, (2, n)) + 1j * rng.integers(-500, 500, (2, n))
    vr, vi = transform.forward(8 * x.real.astype(np.int64), 8 * x.imag.astype(np.int64))
    spectrum = np.empty((2, n), dtype=complex)
    spectrum[:, transform.rev] = vr + 1j * vi
    error = np.max(np.abs(spectrum - np.fft.fft(x) * 8 / n))
    ur, ui = transform.inverse(vr, vi)
    q = {4: 1, 8: 2, 16: 2, 64: 3}[p]
    reference = np.fft.ifft(spectrum) * n / 2**q
    inverse_error = np.max(np.abs(ur + 1j * ui - reference))
    print(f"P={p}: forward error {error:.2f} LSB, inverse error {inverse_error:.2f} LSB")
    # Allow about one LSB per stage for the rounding of products and halvings.
    assert error < 3
    assert inverse_error < transform.stages


def make_coefficients(p, rng):
    """Quantized coefficients of a random response of 2P + 1 taps, largest magnitude 1.0."""
    n = 4 * p
    taps = np.zeros(n, dtype=complex)
    taps[: 2 * p + 1] = (rng.normal(size=2 * p + 1) + 1j * rng.normal(size=2 * p + 1)) * np.exp(
        -0.5 * ((np.arange(2 * p + 1) - p) / (p / 2)) ** 2
    )
    spectrum = np.fft.fft(taps)
    spectrum /= np.max(np.abs(spectrum))
    quant = np.round(spectrum * 1023)
    response = np.fft.ifft(quant / 1024)
    return quant.real.astype(np.int64), quant.imag.astype(np.int64), response


def load_bank(records, bank, coef_re, coef_im):
    for k, (re, im) in enumerate(zip(coef_re, coef_im)):
        word = (int(re) & 0xFFF) | ((int(im) & 0xFFF) << 16)
        for phase in range(4):
            rec = {"ig_valid": 0, "ig_sb": 0, "cm_pend_cd_bank": bank, **IDLE_WINDOW}
            rec.update(bus_fields("ig", np.zeros((4, 1), dtype=np.int64)))
            if phase == 0:
                rec.update({"cd_win_req": 1, "cd_win_we": 1, "cd_win_addr": (bank << 9) | k, "cd_win_wdata": word})
            records.append(rec)


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_overlap_save(p):
    rng = np.random.default_rng(10 + p)
    coef_re, coef_im, response = make_coefficients(p, rng)
    records = []
    load_bank(records, 1, coef_re, coef_im)
    beats = []
    valid = gaps(rng, 60)
    for k, is_valid in enumerate(valid):
        data = np.clip(np.round(rng.normal(0, 256, (4, 2 * p))), -2048, 2047).astype(np.int64)
        token = int(k == 0)
        rec = {"ig_valid": int(is_valid), "ig_sb": frame.sideband(token=token), "cm_pend_cd_bank": 1, **IDLE_WINDOW}
        rec.update(bus_fields("ig", data))
        records.append(rec)
        if is_valid:
            beats.append(data)
    model = run(cdeq.CdeqModel(p), records)
    assert all(not e["err"] for e in model.expect["window"])
    out = stream_data(model.expect["stream"])
    stream = np.concatenate(beats, axis=1)
    x = stream[0] + 1j * stream[1]
    y = stream[2] + 1j * stream[3]
    n = 4 * p
    taps = response[: 2 * p + 1]
    errors = []
    for source, re, im in ((x, out[0], out[1]), (y, out[2], out[3])):
        direct = np.convolve(source, taps)[: source.size]
        got = re + 1j * im
        errors.append(got[n:] - direct[n:])
    error = np.concatenate(errors)
    power = np.mean(np.abs(error) ** 2)
    snr = 10 * np.log10(np.mean(np.abs(np.concatenate([x, y])) ** 2) / power)
    print(f"P={p}: error power {power:.2f} LSB^2, SNR {snr:.1f} dB against a direct convolution")
    assert snr > 30
    assert np.max(np.abs(error)) < 16


def test_bank_switch_on_token():
    p = 8
    rng = np.random.default_rng(3)
    coef_re, coef_im, _ = make_coefficients(p, rng)
    records = []
    load_bank(records, 1, coef_re, coef_im)
    switch = 7
    for k in range(16):
        data = rng.integers(-400, 400, (4, 2 * p))
        rec = {"ig_valid": 1, "ig_sb": frame.sideband(token=int(k == switch), lane=3), "cm_pend_cd_bank": 1,
               **IDLE_WINDOW}
        rec.update(bus_fields("ig", data))
        records.append(rec)
    model = run(cdeq.CdeqModel(p), records)
    identity = run(cdeq.CdeqModel(p), [dict(r, ig_sb=0) for r in records])
    same = [np.array_equal(stream_data([a]), stream_data([b]))
            for a, b in zip(model.expect["stream"], identity.expect["stream"])]
    print("beats equal to the bank-0 output:", same)
    assert all(same[:switch]) and not any(same[switch:])
    assert model.expect["stream"][switch]["token"] == 1
    assert model.expect["stream"][switch]["lane"] == 3


def test_window_refusals():
    p = 4
    model = cdeq.CdeqModel(p)
    requests = [
        (1, 0x005, 0x0123_0456, 0, 1),   # write to the active bank 0
        (1, 0x205, 0x0123_0456, 0, 0),   # write to bank 1
        (0, 0x205, 0, 0, 0),             # read it back
        (1, 0x210, 0, 0, 1),             # index N is out of range at P = 4
        (1, 0x400, 0, 0, 1),             # bits 11:10 set
        (1, 0x206, 0x77, 1, 1),          # bank lock
        (0, 0x006, 0, 1, 0),             # reads are allowed under the lock
    ]
    records = []
    for write, addr, data, lock, _ in requests:
        for phase in range(4):
            rec = {"ig_valid": 0, "ig_sb": 0, "cm_pend_cd_bank": 0, "cd_win_req": int(phase < 4),
                   "cd_win_we": write, "cd_win_addr": addr, "cd_win_wdata": data, "cm_bank_lock": lock}
            rec.update(bus_fields("ig", np.zeros((4, 2 * p), dtype=np.int64)))
            records.append(rec)
    run(model, records)
    answers = model.expect["window"]
    assert [a["err"] for a in answers] == [r[4] for r in requests]
    assert [a["ack_clock"] for a in answers] == [4 * k + 3 for k in range(len(requests))]
    assert answers[2]["rdata"] == 0x0123_0456
    assert answers[6]["rdata"] == 1024
