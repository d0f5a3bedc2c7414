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


def reference_beats(p, count, spread, rng, first=0):
    """QPSK beats on the reference corners with Gaussian noise of the given spread."""
    beats = []
    for k in range(first, first + count):
        tag = frame.frame_tag(p, 0, k % (fxp.SF_LEN // p), fxp.SEED_X, fxp.SEED_Y)
        data = np.zeros((4, p), dtype=np.int64)
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            for lane in range(p):
                for dim in range(2):
                    level = -724 if (ref >> (2 * lane + dim)) & 1 else 724
                    data[2 * pol + dim, lane] = int(np.clip(level + round(rng.normal(0, spread)), -2047, 2047))
        beats.append((data, tag))
    return beats


@pytest.mark.parametrize("restart", [3, 2, 1])
def test_restart_drops_the_estimate(restart):
    """A restart from LOCKED to FRAME, CMA or WAIT returns S and R to 16,384 in its first clock."""
    p = 8
    ctrl = 0x0508
    rng = np.random.default_rng(11 + restart)
    model = demap.DemapModel(p)
    idle = {"cp_valid": 0, "cp_tag": 0, "cm_pend_format": 0, "cfg_demap_ctrl": ctrl}
    idle.update(bus_fields("cp", np.zeros((4, p), dtype=np.int64)))

    def clock(state, beat=None):
        rec = dict(idle, seq_state=state) if beat is None else beat_record(p, *beat, frame.FMT_QPSK, state, ctrl)
        model.clock(rec)

    # Garble the pilots in LOCKED until a whole block gives a huge S
    garbled = reference_beats(p, 400, 900.0, rng)
    for beat in garbled:
        clock(LOCKED, beat)
        if model.recip[0] != demap.S_RESET:
            break
    for _ in range(40):
        clock(LOCKED)
    huge = list(model.sigma)
    print(f"S before the restart {huge}, R {model.recip}")
    assert min(huge) > 50 * demap.S_RESET and max(model.recip) < 300

    # Enter the restart state for one clock
    clock(restart)
    print(f"S in the first clock of state {restart}: {model.sigma}, R {model.recip}")
    assert model.sigma == [demap.S_RESET, demap.S_RESET]
    assert model.recip == [demap.S_RESET, demap.S_RESET]
    assert model.expect["sigma_x"][-1]["sigma_x"] == demap.S_RESET
    assert model.expect["sigma_y"][-1]["sigma_y"] == demap.S_RESET

    # Relock through DD with clean pilots, and check the LLRs use the initial scale
    for _ in range(20):
        clock(restart)
    clean = reference_beats(p, 12, 40.0, rng, first=len(garbled))
    for beat in clean[:4]:
        clock(7, beat)
    for _ in range(10):
        clock(LOCKED)
    before = len(model.expect["stream"])
    for beat in clean[4:]:
        clock(LOCKED, beat)
    events = model.expect["stream"][before:]
    assert len(events) == len(clean) - 4
    for event, (data, _) in zip(events, clean[4:]):
        llr = event["llr"].reshape(2, p, 4)
        for pol in range(2):
            u = demap.distance_terms((data[2 * pol], data[2 * pol + 1]), frame.FMT_QPSK)
            want = demap.llr(u, demap.scale_word(8, demap.S_RESET, frame.FMT_QPSK))
            assert np.array_equal(llr[pol], want)
            assert np.count_nonzero(llr[pol, :, :2]) > p
    print(f"{len(events)} beats after the relock demapped with R = {demap.S_RESET}")


def test_block_ending_after_a_restart_is_dropped():
    """A block whose last beat enters just before the restart changes neither S nor R."""
    p = 8
    ctrl = 0x0508
    rng = np.random.default_rng(5)
    model = demap.DemapModel(p)
    beats = reference_beats(p, 400, 900.0, rng)
    records = []
    for data, tag in beats:
        records.append(beat_record(p, data, tag, frame.FMT_QPSK, LOCKED, ctrl))
    # find the 32nd reference beat, which completes the first block at K = 5
    references = [index for index, (_, tag) in enumerate(beats) if tag.trn or tag.plt]
    last = references[31]
    for rec in records[: last + 1]:
        model.clock(rec)
    restart = dict(records[last], cp_valid=0, seq_state=3)
    for _ in range(60):
        model.clock(restart)
    values = [e["sigma_x"] for e in model.expect["sigma_x"]]
    print(f"S of X after a block ends in FRAME: {values}, R {model.recip}")
    assert values == [demap.S_RESET]
    assert model.sigma == [demap.S_RESET, demap.S_RESET] and model.recip == [demap.S_RESET, demap.S_RESET]
    assert not model.recip_due
