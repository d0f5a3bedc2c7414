"""foe model: CORDIC, coarse estimate, NCO derotation and the pilot loop."""

import numpy as np

from model_drive import bus_fields, run
from zmdv.model import foe, frame, fxp


def test_cordic_against_arctan2():
    rng = np.random.default_rng(1)
    worst = 0
    for _ in range(3000):
        x, y = (int(v) for v in rng.integers(-(1 << 17), 1 << 17, 2))
        # the 13-bit pilot sums and 18-bit correlation sums stay above this size
        if abs(x) + abs(y) < 1 << 15:
            continue
        want = np.arctan2(y, x) / (2 * np.pi) * 65536
        got = foe.atan(x, y)
        diff = (got - want + 32768) % 65536 - 32768
        worst = max(worst, abs(diff))
    print(f"largest CORDIC error {worst:.2f} of 65536 per turn")
    assert worst < 4


def stream(p, beats, freq, phase0, rng, noise=10.0):
    """Pilot-bearing QPSK beats with a carrier offset of `freq` turns per symbol."""
    records = []
    for beat in range(beats):
        tag = frame.frame_tag(p, 0, beat % (fxp.SF_LEN // p), fxp.SEED_X, fxp.SEED_Y)
        n = beat * p + np.arange(p)
        data = []
        for pol, seed in enumerate((fxp.SEED_X, fxp.SEED_Y)):
            re, im, is_ref = frame.reference_symbols(seed, frame.FMT_QPSK, (beat * p) % fxp.SF_LEN, p)
            rand = (1 - 2 * rng.integers(0, 2, p)) * 724 + 1j * (1 - 2 * rng.integers(0, 2, p)) * 724
            sym = np.where(is_ref, re + 1j * im, rand) * np.exp(2j * np.pi * (freq * n + phase0))
            sym = sym + noise * (rng.normal(size=p) + 1j * rng.normal(size=p))
            data += [np.round(sym.real).astype(np.int64), np.round(sym.imag).astype(np.int64)]
        rec = {"sy_valid": 1, "sy_tag": tag.encode(p), "sy_corr_valid": 0, "sy_corr_re": 0, "sy_corr_im": 0,
               "cm_pend_foe_gain": foe.RST_GAIN, "cfg_foe_ctrl": 0x0020_4001, "seq_state": 5, "seq_clear": 0}
        rec.update(bus_fields("sy", np.stack(data)))
        records.append(rec)
    return records


def residual_phase(events, p, count):
    out = np.concatenate([np.stack([e[b] for b in frame.BUS_NAMES]) for e in events[-count:]], axis=1)
    z = (out[0] + 1j * out[1]) ** 4
    return np.unwrap(np.angle(z)) / 4


def detection(records, at, freq):
    """Insert the correlation strobe of a detection, after the training has left the unit."""
    for rec in records[:at]:
        rec["seq_state"] = 3
    angle = 2 * np.pi * freq
    records[at].update({"sy_corr_valid": 1, "sy_corr_re": int(40000 * np.cos(angle)) & 0xFFFFFFFF,
                        "sy_corr_im": int(40000 * np.sin(angle)) & 0xFFFFFFFF})


def test_coarse_estimate_and_pilot_loop():
    p = 8
    rng = np.random.default_rng(4)
    freq = 0.0123
    records = stream(p, 1600, freq, 0.1, rng)
    detection(records, 20, freq + 0.0002)
    for rec in records:
        rec["cfg_foe_ctrl"] = 0x0020_4000
    model = run(foe.FoeModel(p), records)
    words = [fxp.sfield(e["freq"], 0, 32) / 2**24 for e in model.expect["freq"]]
    print(f"frequency words: first {words[1]:.6f}, last {words[-1]:.6f} (true {freq})")
    assert abs(words[1] - (freq + 0.0002)) < 2e-5
    assert abs(words[-1] - freq) < abs(words[1] - freq)
    drift = residual_phase(model.expect["stream"], p, 200)
    slope = np.polyfit(np.arange(drift.size), drift, 1)[0] / (2 * np.pi)
    print(f"residual frequency after the loop {slope:.2e} turn per symbol")
    assert abs(slope) < 1e-4
    assert model.expect["coarse"][-1]["coarse"] == 1


def test_training_correction_is_unbiased():
    p = 8
    rng = np.random.default_rng(6)
    freq = 0.0123
    records = stream(p, fxp.SF_LEN // p + 48, freq, 0.1, rng)
    detection(records, 20, freq + 0.0004)
    model = run(foe.FoeModel(p), records)
    words = [fxp.sfield(e["freq"], 0, 32) / 2**24 for e in model.expect["freq"]]
    print(f"coarse {words[1]:.6f}, after the training {words[-1]:.6f} (true {freq})")
    assert abs(words[-1] - freq) < 1e-4


def test_reset_passes_symbols_with_table_gain():
    p = 4
    rng = np.random.default_rng(5)
    records = stream(p, 10, 0.0, 0.0, rng, noise=0.0)
    model = run(foe.FoeModel(p), records)
    first = model.expect["stream"][0]
    data = np.stack([fxp.unpack(records[0][f"sy_{b}"], p, 12) for b in frame.BUS_NAMES])
    expected = (data * 2047 + 1024) >> 11
    assert np.array_equal(np.stack([first[b] for b in frame.BUS_NAMES]), expected)


def test_corrupted_training_gives_no_update():
    p = 8
    rng = np.random.default_rng(7)
    freq = 0.0123
    records = stream(p, fxp.SF_LEN // p + 48, freq, 0.1, rng)
    detection(records, 20, freq + 0.0004)
    # random symbols in every lane but the last of the second training
    for rec in records[fxp.SF_LEN // p:fxp.SF_LEN // p + 64 // p]:
        for name in ("sy_xi", "sy_xq", "sy_yi", "sy_yq"):
            lanes = fxp.unpack(rec[name], p, 12)
            lanes[:-1] = (1 - 2 * rng.integers(0, 2, p - 1)) * 724
            rec[name] = int(fxp.pack(lanes, 12))
    model = run(foe.FoeModel(p), records)
    words = [fxp.sfield(e["freq"], 0, 32) / 2**24 for e in model.expect["freq"]]
    steps = np.abs(np.diff(words[1:]))
    print(f"coarse {words[1]:.6f}, last {words[-1]:.6f}, largest step {steps.max():.2e} (true {freq})")
    assert steps.max() < 2**-8, "the corrupted training moved the word"
    assert abs(words[-1] - freq) < 1e-3
