"""zm_ingress unit testbench: deskew, reset, residuals and AGC settling against NumPy."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv.model import fxp, ingress
from zmdv.sim import params_from_env

LANES = ("xi", "xq", "yi", "yq")
CFG_OFF = {"cfg_ing_skew": 0, "cfg_ing_dc": 0, "cfg_ing_gsop": 0, "cfg_ing_agc": 0}
CFG_RESET = {"cfg_ing_skew": 0, "cfg_ing_dc": 0x102, "cfg_ing_gsop": 0x2801, "cfg_ing_agc": 0x0200_0081}
TARGET = 2 * 512**2


def half_beats(p):
    return 8192 // min(2 * p, 16)


async def start(dut, cfg):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for name in ("adc_valid", "cm_tok", "cm_tok_lane", "seq_clear"):
        getattr(dut, name).value = 0
    for name, value in cfg.items():
        getattr(dut, name).value = value
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def drive(dut, raw):
    for row, lane in enumerate(LANES):
        getattr(dut, f"adc_{lane}").value = fxp.pack(raw[row], 8)


def read_beat(dut, p):
    return np.stack([fxp.unpack(int(getattr(dut, f"ig_{lane}").value.to_unsigned()), 2 * p, 12) for lane in LANES])


def delayed(stream, samples):
    out = np.zeros_like(stream)
    if samples:
        out[samples:] = stream[:-samples]
    else:
        out[:] = stream
    return out


@cocotb.test()
async def deskew_and_reset(dut):
    """Identity coefficients: the output is 16 times each lane delayed by its skew, also across a reset."""
    p = params_from_env()["P"]
    rng = np.random.default_rng(2)
    skews = (0, 16, 5, 11)
    cfg = dict(CFG_OFF, cfg_ing_skew=skews[0] | skews[1] << 8 | skews[2] << 16 | skews[3] << 24)
    await start(dut, cfg)
    reset_clock = 120
    segments, seen = [[], []], [[], []]
    segment = 0
    carried = (0, 0)
    for clock in range(280):
        in_reset = reset_clock <= clock < reset_clock + 3
        dut.rst_n.value = 0 if in_reset else 1
        if clock == reset_clock:
            segment = 1
        first_after = clock == reset_clock + 3
        valid = not in_reset and clock < 260 and (first_after or rng.random() >= 0.25)
        dut.adc_valid.value = int(valid)
        # the token and lane of a beat come one clock after it
        dut.cm_tok.value, dut.cm_tok_lane.value = carried
        token = valid and rng.random() < 0.1
        lane = int(rng.integers(0, 64))
        carried = (int(token), lane)
        if valid:
            raw = rng.integers(-128, 128, (4, 2 * p))
            drive(dut, raw)
            segments[segment].append((raw, int(token) | lane << 2))
        await ReadOnly()
        if dut.rst_n.value and dut.ig_valid.value:
            seen[segment].append((read_beat(dut, p), int(dut.ig_sb.value)))
        await RisingEdge(dut.clk)
    dut._log.info(f"beats before reset {len(segments[0])} (out {len(seen[0])}), after {len(segments[1])} (out {len(seen[1])})")
    assert len(seen[1]) == len(segments[1])
    for part in range(2):
        if not seen[part]:
            continue
        stream = np.concatenate([raw for raw, _ in segments[part]], axis=1)
        expect = np.stack([16 * delayed(stream[row], skews[row]) for row in range(4)])
        got = np.concatenate([beat for beat, _ in seen[part]], axis=1)
        assert np.array_equal(got, expect[:, : got.shape[1]]), f"segment {part} differs from the deskewed input"
        assert [sb for _, sb in seen[part]] == [sb for _, sb in segments[part]][: len(seen[part])]


@cocotb.test()
async def skew_change(dut):
    """Skew writes while beats flow: each beat uses the skew present in the clock it enters the unit."""
    p = params_from_env()["P"]
    rng = np.random.default_rng(3)
    await start(dut, CFG_OFF)
    history = np.zeros((4, 16), dtype=np.int64)
    expected, seen = [], []
    skews = [0, 0, 0, 0]
    for clock in range(240):
        # change the skews on random clocks, often in the clock of a beat
        if clock == 0 or rng.random() < 0.2:
            skews = [int(s) for s in rng.integers(0, 17, 4)]
        dut.cfg_ing_skew.value = skews[0] | skews[1] << 8 | skews[2] << 16 | skews[3] << 24
        valid = clock < 220 and rng.random() >= 0.25
        dut.adc_valid.value = int(valid)
        if valid:
            raw = rng.integers(-128, 128, (4, 2 * p))
            drive(dut, raw)
            joined = np.concatenate([history, raw], axis=1)
            history = joined[:, -16:]
            expected.append(np.stack([16 * joined[row, 16 - skews[row]: 16 - skews[row] + 2 * p] for row in range(4)]))
        await ReadOnly()
        if dut.ig_valid.value:
            seen.append(read_beat(dut, p))
        await RisingEdge(dut.clk)
    dut._log.info(f"{len(expected)} beats in, {len(seen)} out")
    assert len(seen) == len(expected)
    for index, (got, want) in enumerate(zip(seen, expected)):
        assert np.array_equal(got, want), f"beat {index} differs from the input deskewed with its own skews"


def impaired(rng, p, sigma, dc=(0, 0, 0, 0), gain_q=(1.0, 1.0), phase_deg=0.0, sources=None):
    phase = np.deg2rad(phase_deg)
    i = rng.normal(0, sigma, (2, 2 * p))
    q = rng.normal(0, sigma, (2, 2 * p))
    if sources is not None:
        sources.append(np.stack([i, q], axis=1))
    raw = np.empty((4, 2 * p))
    raw[0] = i[0] + dc[0]
    raw[1] = gain_q[0] * (q[0] * np.cos(phase) + i[0] * np.sin(phase)) + dc[1]
    raw[2] = i[1] + dc[2]
    raw[3] = gain_q[1] * (q[1] * np.cos(phase) - i[1] * np.sin(phase)) + dc[3]
    return np.clip(np.round(raw), -128, 127).astype(np.int64)


async def run_periods(dut, p, source, periods, model=None, cfg=None):
    """Drive back-to-back beats and return the output beats of the measurement half of the last period."""
    half = half_beats(p)
    total = periods * 2 * half
    kept = []
    for beat in range(total + 8):
        dut.adc_valid.value = int(beat < total)
        if beat < total:
            raw = source(beat)
            drive(dut, raw)
            if model is not None:
                rec = dict(cfg, adc_valid=1, cm_tok=0, cm_tok_lane=0)
                rec.update({f"adc_{lane}": fxp.pack(raw[row], 8) for row, lane in enumerate(LANES)})
                model.clock(rec)
        elif model is not None and beat == total:
            # one clock more lets the model take the token of the last beat
            model.clock(dict(cfg, adc_valid=0, cm_tok=0, cm_tok_lane=0))
        await ReadOnly()
        out_index = beat - 7
        if dut.ig_valid.value and total - 2 * half <= out_index < total - half:
            kept.append(read_beat(dut, p))
        await RisingEdge(dut.clk)
        if beat % (2 * half) == 0:
            dut._log.info(f"period {beat // (2 * half)}")
    return np.concatenate(kept, axis=1).astype(float)


def residuals(dut, out, source, gains):
    """DC, level, and the I/Q ratio and correlation of the least-squares response to the source components."""
    result = []
    for pol in range(2):
        i, q = out[2 * pol], out[2 * pol + 1]
        dc = max(abs(i.mean()), abs(q.mean())) / (16 * gains[pol] / 1024)
        power_db = 10 * np.log10((i**2 + q**2).mean() / TARGET)
        basis = np.stack([source[pol, 0], source[pol, 1], np.ones(source.shape[2])], axis=1)
        gain_i = np.linalg.lstsq(basis, i, rcond=None)[0][:2]
        gain_q = np.linalg.lstsq(basis, q, rcond=None)[0][:2]
        iq_db = 10 * np.log10((gain_i @ gain_i) / (gain_q @ gain_q))
        corr = abs(gain_i @ gain_q) / (gain_i @ gain_i)
        dut._log.info(f"pol {pol}: DC {dc:.2f} ADC LSB, power {power_db:+.2f} dB, I/Q {iq_db:+.3f} dB, correlation {corr:.4f}")
        result.append((dc, power_db, iq_db, corr))
    return result


def gains(dut):
    return [int(dut.u_pol_x.pl_g_next_q.value), int(dut.u_pol_y.pl_g_next_q.value)]


@cocotb.test()
async def residual_bounds(dut):
    """DC, I/Q imbalance and level after the stated number of periods, and the last block against the model."""
    p = params_from_env()["P"]
    rng = np.random.default_rng(4)
    await start(dut, CFG_RESET)
    periods = int(os.environ.get("IG_PERIODS", "8"))
    half = half_beats(p)
    model = ingress.IngressModel(p)
    sources = []
    out = await run_periods(
        dut, p, lambda _: impaired(rng, p, 30, (12, -9, 15, -16), (1.3, 0.75), 12.0, sources), periods, model, CFG_RESET
    )

    # compare the measured block with the model, past the four full Gram-Schmidt steps
    events = model.expect["stream"][-2 * half : -half]
    expect = np.concatenate([np.stack([e[lane] for lane in LANES]) for e in events], axis=1)
    dut._log.info(f"model gains {model.gain}, Gram-Schmidt a {model.gs_a} b {model.gs_b}, updates {model.gs_updates}")
    assert np.array_equal(out, expect), "the last measurement block differs from the model"
    source = np.concatenate(sources[-2 * half : -half], axis=2).astype(float)
    for dc, power_db, iq_db, corr in residuals(dut, out, source, gains(dut)):
        assert dc < 4
        assert abs(power_db) < 0.5
        assert abs(iq_db) < 0.2
        assert corr < 0.02


@cocotb.test()
async def agc_saturated(dut):
    """From a saturated input the level settles, and after a weak input and silence it recovers."""
    p = params_from_env()["P"]
    rng = np.random.default_rng(6)
    await start(dut, CFG_RESET)

    def saturated(_):
        return np.where(rng.random((4, 2 * p)) < 0.5, -128, 127)

    out = await run_periods(dut, p, saturated, 6)
    power_db = [10 * np.log10((out[2 * k] ** 2 + out[2 * k + 1] ** 2).mean() / TARGET) for k in range(2)]
    dut._log.info(f"saturated input after 6 periods: power {power_db[0]:+.2f} / {power_db[1]:+.2f} dB, gains {gains(dut)}")
    assert max(abs(v) for v in power_db) < 0.5
    await run_periods(dut, p, lambda _: impaired(rng, p, 2), 6)
    weak_gains = gains(dut)
    await run_periods(dut, p, lambda _: np.zeros((4, 2 * p), dtype=np.int64), 2)
    held = gains(dut)
    dut._log.info(f"weak input gains {weak_gains}, after silence {held}")
    assert held == weak_gains
    out = await run_periods(dut, p, lambda _: impaired(rng, p, 30), 8)
    power_db = [10 * np.log10((out[2 * k] ** 2 + out[2 * k + 1] ** 2).mean() / TARGET) for k in range(2)]
    dut._log.info(f"recovered after 8 periods: power {power_db[0]:+.2f} / {power_db[1]:+.2f} dB, gains {gains(dut)}")
    assert max(abs(v) for v in power_db) < 0.5
