"""tr model: Farrow interpolator against Lagrange interpolation, and the timing loop on a delayed signal."""

from collections import deque

import numpy as np
import pytest

from model_drive import bus_fields, run
from zmdv import regs
from zmdv.model import fxp, tr


def test_farrow_against_lagrange():
    rng = np.random.default_rng(1)
    a, b, c, d = (rng.integers(-1500, 1500, 4000) for _ in range(4))
    worst = 0.0
    for mu in (0, 1, 64, 128, 200, 255):
        got = tr.farrow(a, b, c, d, mu)
        x = mu / 256
        # Lagrange basis on the points -1, 0, 1, 2
        want = (-x * (x - 1) * (x - 2) / 6 * a + (x + 1) * (x - 1) * (x - 2) / 2 * b
                - (x + 1) * x * (x - 2) / 2 * c + (x + 1) * x * (x - 1) / 6 * d)
        inside = np.abs(want) < 2000
        worst = max(worst, np.max(np.abs(got - want)[inside]))
        if mu == 0:
            assert np.array_equal(got, np.clip(b, -2048, 2047))
    print(f"largest difference from Lagrange interpolation {worst:.2f} LSB")
    assert worst < 2.5


def shaped_samples(count, delay, rng, rolloff=0.25):
    """T/2 samples of a raised-cosine QPSK signal, delayed by `delay` samples, at about 512 rms."""
    symbols = (1 - 2 * rng.integers(0, 2, count)) + 1j * (1 - 2 * rng.integers(0, 2, count))
    up = np.zeros(2 * count, dtype=complex)
    up[0::2] = symbols
    freq = np.fft.fftfreq(up.size, d=0.5)
    mag = np.where(np.abs(freq) <= (1 - rolloff) / 2, 1.0,
                   np.where(np.abs(freq) >= (1 + rolloff) / 2, 0.0,
                            0.5 * (1 + np.cos(np.pi / rolloff * (np.abs(freq) - (1 - rolloff) / 2)))))
    shaped = np.fft.ifft(np.fft.fft(up) * mag * np.exp(-2j * np.pi * freq * delay / 2))
    shaped *= 512 / np.sqrt(np.mean(np.abs(shaped) ** 2))
    return shaped


def records_for(p, x, y, seq_state=2):
    records = []
    for beat in range(x.size // (2 * p)):
        lanes = slice(beat * 2 * p, (beat + 1) * 2 * p)
        data = np.stack([np.round(v[lanes]) for v in (x.real, x.imag, y.real, y.imag)]).astype(np.int64)
        rec = {"cd_valid": 1, "cd_sb": 0, "cm_pend_tr_gain": tr.RST_GAIN, "cfg_tr_ctrl": 0x0010_0431,
               "cfg_tr_path": 0, "seq_state": seq_state, "seq_clear": 0}
        rec.update(bus_fields("cd", np.clip(data, -2048, 2047)))
        records.append(rec)
    return records


def test_delay_when_idle():
    p = 8
    rng = np.random.default_rng(2)
    x = shaped_samples(64 * p, 0.0, rng)
    model = run(tr.TrModel(p), records_for(p, x, x, seq_state=1))
    out = np.concatenate([e["xi"] for e in model.expect["stream"]])
    want = np.clip(np.round(x.real), -2048, 2047)
    assert np.array_equal(out[tr.W + 2:], want[: -(tr.W + 2)])
    assert not model.expect["synth"]


@pytest.mark.parametrize("delay", [0.6, -0.45])
def test_loop_locks_on_a_delayed_signal(delay):
    p = 16
    rng = np.random.default_rng(3)
    blocks = 100
    count = blocks * 256
    x = shaped_samples(count, delay, rng)
    y = shaped_samples(count, delay, rng)
    model = run(tr.TrModel(p), records_for(p, x, y))
    words = [fxp.sfield(e["freq"], 0, fxp.SYNTH_W) for e in model.expect["synth"]]
    print(f"delay {delay}: offset {model.t / 65536:+.3f} samples, lock {model.lock}, "
          f"{len(words)} updates, last word {words[-1]}")
    assert len(words) == blocks
    assert model.lock == 1
    assert model.slip_count == 0
    # The interpolator reads the delayed stream at the delay, modulo one symbol (two samples). Without
    # a synthesizer in the loop the recentering term drives the word to its rail, which is not checked.
    residual = ((model.t / 65536 - delay) + 1) % 2 - 1
    assert abs(residual) < 0.15


def test_phasor_angle_against_atan2():
    rng = np.random.default_rng(4)
    level = rng.integers(-(1 << 25), 1 << 25, 3000)
    err = rng.integers(-(1 << 25), 1 << 25, 3000)
    got = np.array([tr.phasor_angle(int(a), int(b)) for a, b in zip(level, err)])
    want = np.arctan2(err >> 4, level >> 4) / (2 * np.pi) * 65536
    diff = (got - want + 32768) % 65536 - 32768
    print(f"largest CORDIC angle error {np.max(np.abs(diff)):.2f} in 2^-16 turns")
    assert np.max(np.abs(diff)) < 8


@pytest.mark.parametrize("offset_ppm", [120.0, -170.0])
def test_aid_measures_the_clock_offset(offset_ppm):
    from tr.tr_unit_tb import Channel

    p = 16
    channel = Channel(p, offset_ppm, seed=7)
    ctrl = (32 << 24) | (0x10 << 16) | (1 << 12) | (4 << 8) | (3 << 4) | 3
    model = tr.TrModel(p)
    blocks = tr.AID_LEN + tr.AID_AHEAD[p] + 1
    for _ in range(blocks * 256 // p):
        rec = {"cd_valid": 1, "cd_sb": 0, "cm_pend_tr_gain": tr.RST_GAIN, "cfg_tr_ctrl": ctrl,
               "cfg_tr_path": 0, "seq_state": 2, "seq_clear": 0}
        rec.update(bus_fields("cd", channel.beat()))
        model.clock(rec)
    model.flush()
    words = [fxp.sfield(e["freq"], 0, fxp.SYNTH_W) for e in model.expect["synth"]]
    loaded = words[-1] * 200 / 32768
    print(f"clock offset {offset_ppm:+.1f} ppm: aid word {loaded:+.2f} ppm after {len(words)} updates")
    assert all(w == 0 for w in words[:tr.AID_LEN + tr.AID_AHEAD[p] - 1])
    assert abs(loaded + offset_ppm) < 6
    assert model.t == 0


# Start phases near half a symbol, where the detector error is small on both sides. The preset is
# taken from one block's angle, so the check allows 45 degrees, well inside the range where the
# detector error grows with the phase error.
@pytest.mark.parametrize("start", [0.9, -0.9, 1.0])
def test_aid_presets_the_phase(start):
    from tr.tr_unit_tb import Channel

    p = 8
    channel = Channel(p, 0.0, seed=9)
    channel.time += start
    model = tr.TrModel(p)
    first = []
    original = model.update

    # record the phasor of the first update after the handover
    def update(ctrl, gain):
        handed = not model.aid_active and model.block_index > tr.AID_LEN
        if handed and not first:
            first.append(tr.phasor_angle(model.sum_r >> model.scale, model.sum_e >> model.scale))
        original(ctrl, gain)

    model.update = update
    blocks = 2 * tr.AID_LEN + 30
    for _ in range(blocks * 256 // p):
        rec = {"cd_valid": 1, "cd_sb": 0, "cm_pend_tr_gain": tr.RST_GAIN, "cfg_tr_ctrl": 0x2010_3633,
               "cfg_tr_path": 0, "seq_state": 2, "seq_clear": 0}
        rec.update(bus_fields("cd", channel.beat()))
        before = len(model.expect["synth"])
        model.clock(rec)
        if len(model.expect["synth"]) > before:
            channel.word = fxp.sfield(model.expect["synth"][-1]["freq"], 0, fxp.SYNTH_W)
    assert first, "the aid did not hand over"
    angle = (first[0] + 32768) % 65536 - 32768
    print(f"start {start:+.1f} samples: phasor at the first PI update {angle * 360 / 65536:+.1f} degrees, "
          f"offset {model.t / 65536:+.2f} samples")
    assert abs(angle) < 65536 // 8, "the first PI update is more than 45 degrees from lock"


def loop_with_word_path(p, offset_ppm, start, blocks, path=None, clocks=None, seed=None):
    """The model in closed loop with the unit channel, each word delayed by `path` clocks.

    The path is the top level's unless given, and TR_PATH holds `clocks`, its reset unless given.
    """
    from tr.tr_unit_tb import Channel, word_path

    block = 256 // p
    channel = Channel(p, offset_ppm, seed=31 + p if seed is None else seed)
    channel.time += start
    origin = channel.time
    model = tr.TrModel(p)
    ctrl = regs.reset_value("TR_CTRL", p)
    path = word_path(p) if path is None else path
    clocks = regs.reset_value("TR_PATH", p) if clocks is None else clocks
    words = deque([None] * path)
    phase = []
    loaded = []
    lock = handover = None
    for beat in range(blocks * block):
        # sampling phase of the beat against the nominal clock, plus the interpolator offset
        drift = channel.time - origin - 2 * p * beat
        rec = {"cd_valid": 1, "cd_sb": 0, "cm_pend_tr_gain": tr.RST_GAIN, "cfg_tr_ctrl": ctrl,
               "cfg_tr_path": clocks, "seq_state": 2, "seq_clear": 0}
        rec.update(bus_fields("cd", channel.beat()))
        before = len(model.expect["synth"])
        model.clock(rec)
        phase.append(drift + model.current[0] / 65536)
        word = None
        if len(model.expect["synth"]) > before:
            word = fxp.sfield(model.expect["synth"][-1]["freq"], 0, fxp.SYNTH_W)
            loaded.append(word * 200 / 32768)
            if handover is None and not model.aid_active:
                handover = len(loaded)
            if lock is None and model.lock:
                lock = len(loaded)
        words.append(word)
        late = words.popleft()
        if late is not None:
            channel.word = late
        if (beat + 1) % (100 * block) == 0:
            print(f"P={p} block {(beat + 1) // block}: word {channel.word * 200 / 32768:+.1f} ppm, "
                  f"offset {model.t / 65536:+.2f}, lock {model.lock}", flush=True)
    # phase per block, averaged over 8 blocks to leave out the jitter of single blocks
    per_block = np.array(phase).reshape(blocks, block).mean(axis=1)
    smooth = np.convolve(per_block, np.ones(8) / 8, mode="valid")
    return {"words": np.array(loaded), "lock": lock, "handover": handover, "slips": model.slip_count,
            "phase": smooth}


# largest swing of the timing phase after lock, in samples, with the word path of the top level
SWING_MAX = 0.15


def check_word_path_run(p, offset_ppm, result, path, swing_max):
    words = result["words"]
    lock = result["lock"]
    settle = next((n for n in range(len(words)) if np.all(np.abs(words[n:] + offset_ppm) < 5)), None)
    # phase from the lock on against the phase of the last 100 blocks, modulo one symbol
    final = np.mean(result["phase"][-100:])
    swing = (result["phase"][lock:] - final + 1) % 2 - 1 if lock else np.array([np.inf])
    print(f"P={p} {offset_ppm:+.0f} ppm, each word acting {path} clocks after synth_valid: aid hands over at block "
          f"{result['handover']}, lock at block {lock}, word within 5 ppm from block {settle}, slips "
          f"{result['slips']}, phase after lock {swing.min():+.3f} to {swing.max():+.3f} samples")
    assert result["slips"] == 0, f"{result['slips']} slips"
    assert lock is not None and lock <= 200, f"no lock by block 200 (lock at {lock})"
    assert settle is not None and settle <= 400, f"word within 5 ppm only from block {settle}"
    assert np.max(np.abs(swing)) < swing_max, "timing phase swings after lock"


# A clock offset and start phase where RC = 4 swings the phase by a third of a sample at P = 16
# without the compensation: the aid presets most of a sample and leaves a residual of some ppm for
# the PI loop.
@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_loop_with_the_word_path(p):
    from tr.tr_unit_tb import word_path

    assert regs.reset_value("TR_PATH", p) == word_path(p), "TR_PATH reset differs from the top-level word path"
    result = loop_with_word_path(p, 100.0, 0.9, 440)
    check_word_path_run(p, 100.0, result, word_path(p), SWING_MAX)


# A word path of 13 blocks at P = 8, as a slower synthesizer would give, with TR_PATH set to it.
# Without the compensation the phase swings by 0.22 samples after lock.
def test_loop_with_a_long_word_path():
    result = loop_with_word_path(8, 100.0, 0.9, 440, path=400, clocks=400)
    check_word_path_run(8, 100.0, result, 400, 0.1)
