"""zm_tr unit testbench: delay, reset, pull-in and slips against NumPy."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv.model import fxp
from zmdv.sim import params_from_env

SEQ_WAIT = 1
SEQ_CMA = 2
TR_CTRL = 0x0010_0431
TR_GAIN = 0x0E08
DELAY_SAMPLES = 10
BUSES = ("xi", "xq", "yi", "yq")


def rc_pulse(x, beta=0.25):
    """Raised-cosine pulse at symbol-spaced argument x."""
    x = np.asarray(x, dtype=float)
    den = 1.0 - (2.0 * beta * x) ** 2
    safe = np.where(np.abs(den) < 1e-9, 1.0, den)
    value = np.sinc(x) * np.cos(np.pi * beta * x) / safe
    edge = np.pi / 4 * np.sinc(1 / (2 * beta))
    return np.where(np.abs(den) < 1e-9, edge, value)


class Channel:
    """QPSK on both polarizations at two samples per symbol, with a sampling-clock offset."""

    def __init__(self, p, offset_ppm, seed, snr_db=20.0):
        self.p = p
        self.offset = offset_ppm * 1e-6
        self.rng = np.random.default_rng(seed)
        self.symbols = {}
        self.time = 40.0
        self.word = 0
        self.noise = 512 * 10 ** (-snr_db / 20)

    def symbol(self, pol, index):
        key = (pol, index)
        if key not in self.symbols:
            self.symbols[key] = complex(self.rng.choice([-1, 1]), self.rng.choice([-1, 1])) * 512 / 0.93
        return self.symbols[key]

    def beat(self):
        """One beat of 2P samples per component, rows xi, xq, yi, yq."""
        rate = 1.0 + self.offset + self.word * 200e-6 / 32768
        times = self.time + np.arange(2 * self.p) / rate
        self.time += 2 * self.p / rate
        first = int(np.floor(times[0] / 2)) - 12
        last = int(np.ceil(times[-1] / 2)) + 12
        index = np.arange(first, last + 1)
        shape = rc_pulse((times[:, None] - 2 * index[None, :]) / 2)
        out = np.empty((4, 2 * self.p))
        for pol in range(2):
            values = np.array([self.symbol(pol, int(n)) for n in index])
            x = shape @ values
            x += self.rng.normal(0, self.noise, x.shape) + 1j * self.rng.normal(0, self.noise, x.shape)
            out[2 * pol] = x.real
            out[2 * pol + 1] = x.imag
        return np.clip(np.round(out), -2048, 2047).astype(np.int64)


async def start(dut, seq_state):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    dut.cd_valid.value = 0
    dut.cd_sb.value = 0
    dut.seq_clear.value = 0
    dut.seq_state.value = seq_state
    dut.cfg_tr_ctrl.value = TR_CTRL
    dut.cm_pend_tr_gain.value = TR_GAIN
    for bus in BUSES:
        getattr(dut, f"cd_{bus}").value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


def drive(dut, beat):
    for row, bus in enumerate(BUSES):
        getattr(dut, f"cd_{bus}").value = fxp.pack(beat[row], 12)


def read_beat(dut, p):
    return np.stack([fxp.unpack(int(getattr(dut, f"tr_{bus}").value.to_unsigned()), 2 * p, 12) for bus in BUSES])


def delayed(stream, samples):
    """Rows of a sample stream delayed by a whole number of samples, zeros before."""
    out = np.zeros_like(stream)
    out[:, samples:] = stream[:, : stream.shape[1] - samples]
    return out


@cocotb.test()
async def delay_and_reset(dut):
    """With the loop stopped the unit is a delay of W + 2 samples, also across a reset."""
    p = params_from_env()["P"]
    rng = np.random.default_rng(3)
    await start(dut, SEQ_WAIT)
    reset_clock = 150
    segments = [[], []]
    seen = [[], []]
    segment = 0
    clock = 0
    while clock < 320:
        in_reset = reset_clock <= clock < reset_clock + 3
        dut.rst_n.value = 0 if in_reset else 1
        if clock == reset_clock:
            segment = 1
        first_after = clock == reset_clock + 3
        valid = not in_reset and clock < 300 and (first_after or rng.random() >= 0.25)
        dut.cd_valid.value = int(valid)
        if valid:
            beat = rng.integers(-2048, 2048, (4, 2 * p))
            drive(dut, beat)
            segments[segment].append(beat)
        await ReadOnly()
        if dut.rst_n.value and dut.tr_valid.value:
            seen[segment].append(read_beat(dut, p))
            assert int(dut.tr_sb.value) == 0
        await RisingEdge(dut.clk)
        clock += 1
    dut._log.info(f"beats before reset {len(segments[0])} (out {len(seen[0])}), after {len(segments[1])} (out {len(seen[1])})")
    assert len(seen[1]) == len(segments[1])
    for part in range(2):
        if not seen[part]:
            continue
        stream = np.concatenate(segments[part], axis=1)
        expect = delayed(stream, DELAY_SAMPLES)
        got = np.concatenate(seen[part], axis=1)
        assert np.array_equal(got, expect[:, : got.shape[1]]), f"segment {part} differs from the delayed input"
    assert int(dut.synth_freq.value) == 0 and int(dut.tr_lock.value) == 0


async def closed_loop(dut, offset_ppm, blocks):
    p = params_from_env()["P"]
    block = 256 // p
    channel = Channel(p, offset_ppm, seed=11)
    await start(dut, SEQ_CMA)
    lock_block = None
    words = []
    beats = 0
    slips = 0
    t_log = []
    while beats < blocks * block:
        dut.cd_valid.value = 1
        drive(dut, channel.beat())
        beats += 1
        await ReadOnly()
        if dut.synth_valid.value:
            channel.word = dut.synth_freq.value.to_signed()
            words.append(channel.word)
            if lock_block is None and dut.tr_lock.value:
                lock_block = len(words)
        if dut.tr_valid.value and int(dut.tr_sb.value) & 2:
            slips += 1
        t_log.append(int(dut.tr_status.value.to_unsigned()))
        await RisingEdge(dut.clk)
        if beats % (64 * block) == 0:
            dut._log.info(f"block {beats // block}: word {channel.word * 200 / 32768:+.1f} ppm, lock {int(dut.tr_lock.value)}")
    ppm = np.array(words) * 200 / 32768
    status = t_log[-1]
    offset = ((status >> 8) & 31) - (32 if (status >> 12) & 1 else 0) + (status & 255) / 256
    settle = next((n for n in range(len(ppm)) if np.all(np.abs(ppm[n:] + offset_ppm) < 5)), None)
    dut._log.info(f"offset {offset_ppm:+.0f} ppm: lock at block {lock_block}, word within 5 ppm from block {settle}, "
                  f"final word {ppm[-1]:+.2f} ppm, final offset {offset:+.2f} samples, slips {slips}")
    return lock_block, settle, offset, slips


@cocotb.test()
async def pull_in(dut):
    """Pull-in through the synthesizer from the stated offset, within the stated bounds."""
    offset_ppm = float(os.environ.get("TR_OFFSET_PPM", "200"))
    lock_block, settle, offset, slips = await closed_loop(dut, offset_ppm, 820)
    assert lock_block is not None and lock_block <= 200
    assert settle is not None and settle <= 400
    assert abs(offset) <= 1.0
    assert slips == 0


@cocotb.test()
async def forced_slip(dut):
    """A frequency beyond the synthesizer range walks the offset to the edge and slips on a block boundary."""
    p = params_from_env()["P"]
    block = 256 // p
    channel = Channel(p, 600.0, seed=5)
    await start(dut, SEQ_CMA)
    flagged = []
    beat_out = 0
    for beat in range(900 * block):
        dut.cd_valid.value = 1
        drive(dut, channel.beat())
        await ReadOnly()
        if dut.synth_valid.value:
            channel.word = dut.synth_freq.value.to_signed()
        if dut.tr_valid.value:
            if int(dut.tr_sb.value) & 2:
                flagged.append(beat_out)
            beat_out += 1
        await RisingEdge(dut.clk)
    count = int(dut.tr_slip_count.value)
    dut._log.info(f"slip beats {flagged[:8]}, count {count}")
    assert len(flagged) >= 1
    assert count == len(flagged)
    assert all(index % block == 0 for index in flagged)
