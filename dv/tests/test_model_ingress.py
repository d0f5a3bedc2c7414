"""ingress model: deskew, ratio function and the stated convergence bounds."""

import functools

import numpy as np
import pytest

from model_drive import run
from zmdv.model import fxp, ingress

RESET_CFG = {"cfg_ing_skew": 0, "cfg_ing_dc": 0x102, "cfg_ing_gsop": 0x2801, "cfg_ing_agc": 0x0200_0081}


def adc_record(raw, **extra):
    rec = {"adc_valid": 1, "cm_tok": 0, "cm_tok_lane": 0, **RESET_CFG}
    rec.update({f"adc_{lane}": fxp.pack(raw[k], 8) for k, lane in enumerate(ingress.LANES)})
    rec.update(extra)
    return rec


def test_ratio_against_division():
    rng = np.random.default_rng(1)
    for _ in range(2000):
        den = int(rng.integers(1, 1 << int(rng.integers(1, 40))))
        num = int(rng.integers(-2 * den, 2 * den + 1))
        got = ingress.ratio(num, den)
        assert abs(got - num * 16384 / den) <= 3 + abs(num / den) * 16384 * 2**-13
    assert ingress.ratio(5, 0) == ((((1 << 17) - 1) >> 2) * 65535) >> 15


def test_deskew():
    p = 4
    skew = 0x10_0B_05_00 | 16
    records = []
    for beat in range(8):
        raw = np.zeros((4, 2 * p), dtype=np.int64)
        if beat == 1:
            raw[:, 0] = 10
        rec = adc_record(raw, cfg_ing_skew=skew, cfg_ing_dc=0, cfg_ing_gsop=0, cfg_ing_agc=0)
        records.append(rec)
    model = run(ingress.IngressModel(p), records)
    stream = np.concatenate([np.stack([e[b] for b in ingress.LANES]) for e in model.expect["stream"]], axis=1)
    positions = [int(np.flatnonzero(stream[lane])[0]) for lane in range(4)]
    print("impulse positions per lane:", positions)
    assert positions == [2 * p + 16, 2 * p + 5, 2 * p + 11, 2 * p + 16]
    assert stream[1, positions[1]] == 160


@functools.lru_cache(maxsize=None)
def impaired_run(p, periods, seed):
    """Ingress output and source over the measurement block after `periods` periods, for DC and IQ imbalance."""
    rng = np.random.default_rng(seed)
    model = ingress.IngressModel(p)
    dc = np.array([12, -9, 15, -16])
    phase = np.deg2rad(12)
    records, sources = [], []
    for _ in range((2 * periods + 1) * model.half):
        i = rng.normal(0, 30, (2, 2 * p))
        q = rng.normal(0, 30, (2, 2 * p))
        raw = np.empty((4, 2 * p))
        raw[0] = i[0] + dc[0]
        raw[1] = 1.3 * (q[0] * np.cos(phase) + i[0] * np.sin(phase)) + dc[1]
        raw[2] = i[1] + dc[2]
        raw[3] = 0.75 * q[1] + dc[3]
        records.append(adc_record(np.clip(np.round(raw), -128, 127).astype(np.int64)))
        sources.append(np.stack([i, q], axis=1))
    # one clock more lets the model take the token of the last beat
    run(model, records + [dict(records[-1], adc_valid=0)])
    last = model.expect["stream"][-model.half:]
    out = np.concatenate([np.stack([e[b] for b in ingress.LANES]) for e in last], axis=1).astype(float)
    source = np.concatenate(sources[-model.half:], axis=2).astype(float)
    return model, out, source


def fitted_balance(out, source, pol):
    """I/Q power ratio in dB and correlation of the output's response to the source components."""
    basis = np.stack([source[pol, 0], source[pol, 1], np.ones(source.shape[2])], axis=1)
    gain_i = np.linalg.lstsq(basis, out[2 * pol], rcond=None)[0][:2]
    gain_q = np.linalg.lstsq(basis, out[2 * pol + 1], rcond=None)[0][:2]
    ratio_db = 10 * np.log10((gain_i @ gain_i) / (gain_q @ gain_q))
    return ratio_db, abs(gain_i @ gain_q) / (gain_i @ gain_i)


@pytest.mark.parametrize("p", [8, 16, 64])
def test_stated_bounds(p):
    """The accuracy table: DC and I/Q after 8 periods and power after 6, so all after 8."""
    model, out, source = impaired_run(p, 8, p)
    target = 2 * 512**2
    for pol in range(2):
        i, q = out[2 * pol], out[2 * pol + 1]
        dc = max(abs(i.mean()), abs(q.mean())) / (16 * model.gain[pol] / 1024)
        power_db = 10 * np.log10((i**2 + q**2).mean() / target)
        iq_db, corr = fitted_balance(out, source, pol)
        sample_corr = abs(((i - i.mean()) * (q - q.mean())).mean()) / i.var()
        print(f"P={p} pol {pol}: DC {dc:.2f} ADC LSB, power {power_db:+.3f} dB, I/Q {iq_db:+.3f} dB, "
              f"correlation {corr:.4f} (sample correlation of the block {sample_corr:.4f})")
        assert dc < 4
        assert abs(power_db) < 0.5
        assert abs(iq_db) < 0.2
    assert len(model.expect["stat"]) == 9
    power = model.expect["stat"][-1]["power_x"] / 256
    print(f"published X power {power:.0f} LSB^2")
    assert 0.8 < power / (30**2 + (1.3 * 30) ** 2 + 12**2 + 9**2) < 1.2


@pytest.mark.parametrize("p", [8, 16, 64])
def test_stated_correlation_bound(p):
    _, out, source = impaired_run(p, 8, p)
    for pol in range(2):
        _, corr = fitted_balance(out, source, pol)
        print(f"P={p} pol {pol}: correlation {corr:.4f}")
        assert corr < 0.02


def spec_step(sums, a, b, updates, shift):
    """One Gram-Schmidt update as the specification writes it, from block sums of Q = 13."""
    s_i, s_q, s_ii, s_qq, s_iq = sums
    mi, mq = s_i >> 9, s_q >> 9
    c_ii = max(0, (s_ii >> 13) - ((mi * mi) >> 8))
    c_qq = max(0, (s_qq >> 13) - ((mq * mq) >> 8))
    c_iq = (s_iq >> 13) - ((mi * mq) >> 8)
    step = shift if updates == 4 else 0
    e = max(-32768, min(32767, ingress.ratio(-c_iq, c_ii))) >> step
    c = 16384 + ((max(0, min(65535, ingress.ratio(3 * c_ii + c_qq, c_ii + 3 * c_qq))) - 16384) >> step)
    a_next = max(4096, min(32767, (c * a) >> 14))
    b_next = max(-32768, min(32767, (c * max(-32768, min(32767, b + e))) >> 14))
    return a_next, b_next, min(4, updates + 1)


def test_gsop_gear_and_step():
    """Full steps for four updates, then steps of 2^-GSOP_SHIFT, and a restart when GSOP_EN is cleared."""
    rng = np.random.default_rng(7)
    model = ingress.IngressModel(8)
    gsop = 0x3801
    a, b, updates = 16384, 0, 0
    for index in range(8):
        enable = index != 6
        rec = dict(RESET_CFG, cfg_ing_gsop=gsop if enable else 0)
        n = 8192
        i = rng.normal(40, 400, n).round().astype(np.int64)
        q = (rng.normal(-30, 500, n) + 0.3 * i).round().astype(np.int64)
        sums = (int(i.sum()), int(q.sum()), int((i * i).sum()), int((q * q).sum()), int((i * q).sum()))
        model.s_i[0], model.s_q[0], model.s_ii[0], model.s_qq[0], model.s_iq[0] = sums
        model.s_out[0] = 0
        model.update(rec)
        if enable:
            a, b, updates = spec_step(sums, a, b, updates, 3)
        else:
            a, b, updates = 16384, 0, 0
        print(f"update {index}: a {model.gs_a[0]} b {model.gs_b[0]}, count {model.gs_updates[0]}")
        assert (model.gs_a[0], model.gs_b[0], model.gs_updates[0]) == (a, b, updates)
    assert model.gs_updates[0] == 1
