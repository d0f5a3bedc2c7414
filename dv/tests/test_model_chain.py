"""The model chain from the equalizer input to the LLRs acquires a clean frame-aligned link."""

import numpy as np
import pytest

from zmdv import framing
from zmdv.model import chain, frame, fxp


def transmit(p, symbols_count, offset, freq, rng):
    """T/2 samples at the mimo input (symbols on even samples) and the sent QPSK bits per polarization."""
    n = np.arange(symbols_count)
    pos = (n - offset) % fxp.SF_LEN
    samples = []
    bits = []
    for seed in (fxp.SEED_X, fxp.SEED_Y):
        signs, is_ref = frame.reference_signs(seed)
        data = rng.integers(0, 2, (symbols_count, 2))
        sign = np.where(is_ref[pos][:, None], signs[pos], data)
        bits.append(sign)
        sym = 724 * ((1 - 2 * sign[:, 0]) + 1j * (1 - 2 * sign[:, 1])) * np.exp(2j * np.pi * (freq * n + 0.05))
        half = np.empty(2 * symbols_count, dtype=complex)
        half[0::2] = sym
        half[1::2] = 0.5 * (sym + np.roll(sym, -1))
        samples.append(half)
    rows = []
    for half in samples:
        rows += [np.clip(np.round(half.real), -2048, 2047).astype(np.int64),
                 np.clip(np.round(half.imag), -2048, 2047).astype(np.int64)]
    return np.stack(rows), bits


@pytest.mark.parametrize("p", [8, 16])
def test_acquire_from_mimo_to_demap(p):
    rng = np.random.default_rng(11)
    # the first training arrives after the frame search has filled its history
    offset, freq = 237, 0.004
    total = offset + 2 * fxp.SF_LEN + 64 * 4
    samples, bits = transmit(p, total, offset, freq, rng)
    link = chain.Chain(p, first="mimo", config={"seq_state": 2})
    beats = samples.shape[1] // (2 * p)
    states = []
    for beat in range(beats):
        if beat == 20:
            link.set(seq_state=3)
        sync = link.models["sync"]
        if sync.found and link.config["seq_state"] == 3:
            link.set(seq_state=4)
        if link.models["foe"].coarse_done and link.config["seq_state"] == 4:
            link.set(seq_state=5)
        if link.models["cpr"].lock and link.config["seq_state"] == 5:
            link.set(seq_state=8)
        states.append(link.config["seq_state"])
        lanes = samples[:, beat * 2 * p: (beat + 1) * 2 * p]
        event = {bus: lanes[k] for k, bus in enumerate(frame.BUS_NAMES)}
        event.update({"token": 0, "slip": 0, "lane": 0})
        link.step(event)
    for _ in range(100):
        link.step(None)
    print("sequencer states reached:", sorted(set(states)))
    print("beats per unit:", {unit: len(events) for unit, events in link.outputs.items()})
    assert 8 in states, "the chain did not lock"
    llr_events = link.outputs["demap"]
    assert len(llr_events) > 500
    print("alignment shift", link.models["sync"].shift)

    # demap leaves every beat while locked, so the last cpr beats carry the tags of the last LLR beats
    pairs = list(zip(link.outputs["cpr"][-400:], llr_events[-400:]))
    best = None
    for superframe in range(-3, 4):
        errors = 0
        for tag, out in pairs:
            first = offset + (tag["sf"] + superframe) * fxp.SF_LEN + tag["beat"] * p
            if first < 0 or first + p > total:
                errors = None
                break
            llr = out["llr"].reshape(2, p, 4)
            for pol in range(2):
                sent = bits[pol][first: first + p]
                errors += int(np.sum((llr[pol, :, :2] < 0) != (sent == 1)))
        if errors is not None and (best is None or errors < best[1]):
            best = (superframe, errors)
    print(f"bit errors over the last 400 beats: {best[1]} (superframe offset {best[0]})")
    assert best[1] == 0
    assert all(out["format"] == framing.QPSK for _, out in pairs)


def test_full_chain_keeps_every_beat():
    p = 8
    rng = np.random.default_rng(5)
    link = chain.Chain(p, config={"seq_state": 1})
    beats = [rng.integers(-60, 60, (4, 2 * p)) for _ in range(120)]
    valid = rng.random(200) > 0.3
    outputs = link.run(beats, valid=valid, tokens={30: 2}, drain=120)
    counts = {unit: len(outputs[unit]) for unit in chain.STREAM_UNITS}
    print("beats per unit:", counts)
    # mimo holds its last look-ahead beats until later beats arrive
    held = link.models["mimo"].ahead
    for unit in ("ingress", "cdeq", "tr"):
        assert counts[unit] == 120, unit
    for unit in ("mimo", "sync", "foe"):
        assert counts[unit] == 120 - held, unit
    assert counts["cpr"] == 120 - held - link.models["cpr"].look - link.models["cpr"].hold_len
    assert counts["demap"] == 0, "no LLRs outside LOCKED"
    tokens = [k for k, e in enumerate(outputs["cdeq"]) if e["token"]]
    assert tokens == [30] and outputs["cdeq"][30]["lane"] == 2
    assert sum(e["token"] for e in outputs["sync"]) == 1
