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
    # find the 32nd pilot, which completes the first block at K = 5
    references = [index for index, (_, tag) in enumerate(beats) if tag.plt]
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


QAM_CORNER = 972


def sixteen_qam_beat(p, tag, rng, training):
    """16QAM beat with pilot lane 0 near its reference and a training of the given kind."""
    data = rng.choice([-972, -324, 324, 972], (4, p))
    reference_lanes = 1 if tag.plt else p if (tag.trn and training == "intact") else 0
    for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
        for lane in range(reference_lanes):
            for dim in range(2):
                level = -QAM_CORNER if (ref >> (2 * lane + dim)) & 1 else QAM_CORNER
                data[2 * pol + dim, lane] = level + round(rng.normal(0, 40))
    if tag.trn and training == "random":
        data = rng.choice([-QAM_CORNER, QAM_CORNER], (4, p))
    return np.clip(data, -2047, 2047).astype(np.int64)


def pilot_power(data, tag, pol):
    """Error power of lane 0 against its reference, computed from the specification."""
    ref = tag.ref_x if pol == 0 else tag.ref_y
    power = 0
    for dim in range(2):
        level = -QAM_CORNER if (ref >> dim) & 1 else QAM_CORNER
        error = int(np.clip(int(data[2 * pol + dim, 0]) - level, -2047, 2047))
        power += error * error
    return power


def estimate_run(beats, ctrl=0x0508):
    """S of both polarizations after one block of 32 pilots in LOCKED."""
    p = 8
    records = [beat_record(p, data, tag, frame.FMT_16QAM, LOCKED, ctrl) for data, tag in beats]
    idle = dict(records[-1], cp_valid=0)
    model = run(demap.DemapModel(p), records + [idle] * 50)
    return [model.expect[name][-1][name] for name in ("sigma_x", "sigma_y")]


def training_block(training, rng):
    """Beats from 20 pilots before a training to the 32nd pilot after reset, in 16QAM at P = 8."""
    p = 8
    per_sf = fxp.SF_LEN // p
    beats = []
    for k in range(per_sf - 160, per_sf + 97):
        sf, beat = divmod(k, per_sf)
        tag = frame.frame_tag(p, sf, beat, fxp.SEED_X, fxp.SEED_Y)
        tag.token = int(not beats)
        beats.append((sixteen_qam_beat(p, tag, rng, training), tag))
    return beats


def test_training_leaves_the_noise_estimate():
    """A training of random corners inside a block adds nothing to S, while every pilot does."""
    rng = np.random.default_rng(6321)
    random_beats = training_block("random", rng)
    pilots = [(data, tag) for data, tag in random_beats if tag.plt]
    trainings = [tag for _, tag in random_beats if tag.trn]
    print(f"{len(pilots)} pilots and {len(trainings)} training beats in the block")
    assert len(pilots) == 32 and len(trainings) == 8
    assert random_beats[-1][1].plt

    # Check S against the lane-0 pilot errors alone
    want = [sum(pilot_power(data, tag, pol) for data, tag in pilots) >> 5 for pol in range(2)]
    got = estimate_run(random_beats)
    print(f"S with a training of random corners {got}, from the pilots alone {want}")
    assert got == want
    assert max(want) < 4 * 2 * 40**2

    # Replace the training by one on its references
    intact_beats = [
        (sixteen_qam_beat(8, tag, rng, "intact"), tag) if tag.trn else (data, tag) for data, tag in random_beats
    ]
    assert estimate_run(intact_beats) == got

    # Turn one pilot half a turn, which must raise S of both polarizations
    turned = [(data.copy(), tag) for data, tag in random_beats]
    index = [k for k, (_, tag) in enumerate(turned) if tag.plt][25]
    data, tag = turned[index]
    data[:, 0] = -data[:, 0]
    raised = [sum(pilot_power(d, t, pol) for d, t in turned if t.plt) >> 5 for pol in range(2)]
    got_turned = estimate_run(turned)
    print(f"S with pilot 25 turned half a turn {got_turned}, from the pilots alone {raised}")
    assert got_turned == raised
    assert all(r > g + 1000 for r, g in zip(raised, got))
