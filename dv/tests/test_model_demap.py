"""demap model against the float max-log LLRs of the testbench framing."""

import numpy as np
import pytest

from model_drive import bus_fields, run
from zmdv import framing
from zmdv.model import demap, frame, fxp

LOCKED = 8


def beat_record(p, data, tag, fmt, state=LOCKED, ctrl=0x608):
    rec = {"cp_valid": 1, "cp_tag": tag.encode(p), "cm_pend_format": fmt, "cfg_demap_ctrl": ctrl, "seq_state": state}
    rec.update(bus_fields("cp", data))
    return rec


@pytest.mark.parametrize("fmt", [frame.FMT_QPSK, frame.FMT_16QAM])
def test_llr_against_float_maxlog(fmt):
    p = 8
    rng = np.random.default_rng(fmt)
    nbits = 4 if fmt else 2
    records = []
    sent = []
    for beat in range(40):
        bits = rng.integers(0, 2, (2 * p, nbits))
        symbols = framing.map_bits(bits, fmt) * 1024
        noisy = symbols + rng.normal(0, 60, symbols.shape) + 1j * rng.normal(0, 60, symbols.shape)
        re = np.clip(np.round(noisy.real), -2048, 2047).astype(np.int64).reshape(2, p)
        im = np.clip(np.round(noisy.imag), -2048, 2047).astype(np.int64).reshape(2, p)
        data = np.stack([re[0], im[0], re[1], im[1]])
        tag = frame.Tag(token=int(beat == 0), beat=beat + 100)
        records.append(beat_record(p, data, tag, fmt, ctrl=0x602))
        sent.append((re + 1j * im) / 1024)
    model = run(demap.DemapModel(p), records)
    events = model.expect["stream"]
    assert len(events) == 40 and all(e["format"] == fmt for e in events)
    # With S = 16384 (reset) and GAIN 2 the LLR is D / (8 S) in LSB^2, that is D / sigma2 / 8 with
    # sigma2 = S / 1024^2 in symbol units, which keeps every LLR below saturation.
    sigma2 = 16384 / 1024**2
    worst = 0.0
    checked = 0
    for event, rx in zip(events, sent):
        llr = event["llr"].reshape(2, p, 4)
        for pol in range(2):
            ref = framing.maxlog_llr(rx[pol], fmt, sigma2) / 8
            got = llr[pol, :, :nbits]
            clipped = np.abs(ref) < 30
            worst = max(worst, np.max(np.abs(got - ref)[clipped], initial=0))
            assert np.all(np.sign(got[np.abs(ref) >= 1]) == np.sign(ref[np.abs(ref) >= 1]))
            assert np.all(llr[pol, :, nbits:] == 0)
            hard = framing.slice_bits(rx[pol], fmt)
            decided = np.abs(ref) >= 1
            assert np.all((got < 0)[decided] == hard.astype(bool)[decided])
            checked += int(decided.sum())
    print(f"format {fmt}: largest difference from the float max-log LLR {worst:.2f}, {checked} hard decisions")
    assert worst <= 1.0
    assert checked > 0.9 * 40 * 2 * p * nbits


def test_noise_estimate_and_scale():
    p = 8
    rng = np.random.default_rng(3)
    records = []
    sigma = 40.0
    for k in range(2 * 64 * 4 + 10):
        beat = k % (fxp.SF_LEN // p)
        tag = frame.frame_tag(p, 0, beat, fxp.SEED_X, fxp.SEED_Y)
        data = np.zeros((4, p), dtype=np.int64)
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            for lane in range(p):
                si, sq = (ref >> (2 * lane)) & 1, (ref >> (2 * lane + 1)) & 1
                data[2 * pol, lane] = (-724 if si else 724) + round(rng.normal(0, sigma))
                data[2 * pol + 1, lane] = (-724 if sq else 724) + round(rng.normal(0, sigma))
        records.append(beat_record(p, data, tag, frame.FMT_QPSK, state=7, ctrl=0x0508))
    model = run(demap.DemapModel(p), records)
    estimates = model.expect["sigma_x"]
    print("S estimates of X:", [e["sigma_x"] for e in estimates])
    assert estimates[0]["sigma_x"] == 16384
    final = estimates[-1]["sigma_x"]
    assert 0.7 < final / (2 * sigma**2) < 1.3
    assert not model.expect["stream"], "no output outside LOCKED"
