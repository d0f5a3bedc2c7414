"""zm_tr unit testbench: delay, reset, pull-in, ramp and slips against NumPy and the model."""

import os
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv import boundary, regs
from zmdv.model import fxp
from zmdv.sim import params_from_env

SEQ_WAIT = 1
SEQ_CMA = 2
TR_GAIN = 0x0E08
DELAY_SAMPLES = 10
# largest timing phase swing after lock with a word path
PHASE_SWING_MAX = 0.1
# synthesizer word step in ppm, and the rails of the 17-bit word
WORD_PPM = 200 / 32768
WORD_MAX = (1 << 16) - 1
WORD_MIN = -(1 << 16)
RAIL_PPM = 400.0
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
        self.base = -64
        self.drawn = self.base
        self.table = np.zeros((2, 0), dtype=complex)
        self.time = 40.0
        self.word = 0
        self.noise = 512 * 10 ** (-snr_db / 20)

    def symbol_run(self, pol, first, last):
        """Symbols first to last of one polarization, drawn as they are first needed."""
        while self.drawn < last + 1:
            more = self.rng.choice([-1.0, 1.0], (2, 2, 1024))
            self.table = np.concatenate([self.table, (more[:, 0] + 1j * more[:, 1]) * 512 / 0.93], axis=1)
            self.drawn += 1024
        return self.table[pol, first - self.base:last + 1 - self.base]

    def beat(self):
        """One beat of 2P samples per component, rows xi, xq, yi, yq."""
        rate = 1.0 + self.offset + self.word * WORD_PPM * 1e-6
        times = self.time + np.arange(2 * self.p) / rate
        self.time += 2 * self.p / rate
        first = int(np.floor(times[0] / 2)) - 12
        last = int(np.ceil(times[-1] / 2)) + 12
        index = np.arange(first, last + 1)
        shape = rc_pulse((times[:, None] - 2 * index[None, :]) / 2)
        out = np.empty((4, 2 * self.p))
        for pol in range(2):
            values = self.symbol_run(pol, first, last)
            x = shape @ values
            x += self.rng.normal(0, self.noise, x.shape) + 1j * self.rng.normal(0, self.noise, x.shape)
            out[2 * pol] = x.real
            out[2 * pol + 1] = x.imag
        return np.clip(np.round(out), -2048, 2047).astype(np.int64)


def word_path(p):
    """Clocks from synth_valid to the first beat on cd_* sampled with the new word, at the top level."""
    stages = (4 * p).bit_length() - 1
    return 2 * (256 // p) + 8 * stages + 12


def reset_ctrl():
    return regs.reset_value("TR_CTRL", params_from_env()["P"])


async def start(dut, seq_state, ctrl=None, path=0):
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    dut.cd_valid.value = 0
    dut.cd_sb.value = 0
    dut.seq_clear.value = 0
    dut.seq_state.value = seq_state
    dut.cfg_tr_ctrl.value = reset_ctrl() if ctrl is None else ctrl
    dut.cfg_tr_path.value = path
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


def status_offset(status):
    """Offset in use from TR_STATUS, in samples."""
    whole = ((status >> 8) & 31) - (32 if (status >> 12) & 1 else 0)
    return whole + (status & 255) / 256


async def closed_loop(dut, channel, blocks, ramp=None, check_model=False, ctrl=None, word_delay=0, integrator=False):
    """Run the loop against the channel; return per-block words, lock block, slips and the offset trace.

    Each word reaches the channel word_delay clocks after its synth_valid, and TR_PATH holds that delay.
    With integrator set, every update also records whether the loop integrator lies beyond the word range.
    """
    p = params_from_env()["P"]
    block = 256 // p
    probe = boundary.Probe(dut, ["tr"], p).start() if check_model else None
    ctrl = reset_ctrl() if ctrl is None else ctrl
    await start(dut, SEQ_CMA, ctrl, word_delay)
    origin = channel.time
    drifts = []
    lock_block = None
    handover = None
    words = []
    beyond = []
    flagged = []
    offsets = []
    statuses = []
    pending = deque([None] * word_delay)
    beat_out = 0
    for beat in range(blocks * block):
        if ramp is not None:
            channel.offset = ramp(beat / block) * 1e-6
        dut.cd_valid.value = 1
        drifts.append(channel.time - origin - 2 * p * beat)
        drive(dut, channel.beat())
        await ReadOnly()
        status = int(dut.tr_status.value.to_unsigned())
        offsets.append(status_offset(status))
        statuses.append(status)
        word = None
        if dut.synth_valid.value:
            word = dut.synth_freq.value.to_signed()
            words.append(word)
            if integrator:
                beyond.append(dut.u_loop.lp_g_q.value.to_signed() != dut.u_loop.lp_f_q.value.to_signed())
            if handover is None and not (status >> 19) & 1:
                handover = len(words)
            if lock_block is None and dut.tr_lock.value:
                lock_block = len(words)
        pending.append(word)
        late = pending.popleft()
        if late is not None:
            channel.word = late
        if dut.tr_valid.value:
            if int(dut.tr_sb.value) & 2:
                flagged.append(beat_out)
            beat_out += 1
        await RisingEdge(dut.clk)
        if (beat + 1) % (64 * block) == 0:
            dut._log.info(f"block {(beat + 1) // block}: word {channel.word * WORD_PPM:+.1f} ppm, "
                          f"offset {offsets[-1]:+.2f}, aid rounds {(status >> 24) & 15}, lock {int(dut.tr_lock.value)}")
    dut.cd_valid.value = 0
    for _ in range(40):
        await RisingEdge(dut.clk)
    if probe is not None:
        probe.stop()
        mismatch, summary = boundary.check("tr", probe.records[1:], p)
        dut._log.info(f"model against RTL: events compared {summary}")
        assert mismatch is None, str(mismatch)
        assert summary.get("synth", 0) > 0 and summary.get("stream", 0) > 0, "nothing was compared"
    # sampling phase of each beat plus the offset in use, which TR_STATUS shows one clock later
    phase = np.array(drifts[:-1]) + np.array(offsets[1:])
    per_block = phase[: (len(phase) // block) * block].reshape(-1, block).mean(axis=1)
    return {
        "phase": np.convolve(per_block, np.ones(8) / 8, mode="valid"),
        "words": np.array(words) * WORD_PPM,
        "codes": np.array(words),
        "beyond": np.array(beyond, dtype=bool),
        "lock": lock_block,
        "handover": handover,
        "flagged": flagged,
        "offsets": np.array(offsets),
        "statuses": statuses,
        "count": int(dut.tr_slip_count.value),
        "block": block,
    }


@cocotb.test()
async def pull_in(dut):
    """Pull-in from the stated offset: lock in time, no slip, and the synthesizer carries the offset."""
    p = params_from_env()["P"]
    offset_ppm = float(os.environ.get("TR_OFFSET_PPM", "200"))
    blocks = int(os.environ.get("TR_BLOCKS", "300"))
    check_model = os.environ.get("TR_CHECK_MODEL", "0") == "1"
    check_range = os.environ.get("TR_CHECK_RANGE", "0") == "1"
    ctrl = int(os.environ.get("TR_CTRL", str(reset_ctrl())), 0)
    # TR_WORD_PATH is 1 for the path of the top level, or a path in clocks
    word_delay = int(os.environ.get("TR_WORD_PATH", "0"))
    if word_delay == 1:
        word_delay = word_path(p)
        assert regs.reset_value("TR_PATH", p) == word_delay, "TR_PATH reset differs from the top-level word path"
    aid = (ctrl >> 1) & 1
    channel = Channel(p, offset_ppm, seed=int(os.environ.get("TR_SEED", str(11 + p))))
    channel.time += float(os.environ.get("TR_START", "0"))
    result = await closed_loop(dut, channel, blocks, check_model=check_model, ctrl=ctrl, word_delay=word_delay,
                               integrator=check_range)
    ppm = result["words"]
    block = result["block"]
    after = result["offsets"][-block:]
    lock = result["lock"]
    settle = next((n for n in range(len(ppm)) if np.all(np.abs(ppm[n:] + offset_ppm) < 5)), None)
    peak = np.max(np.abs(result["offsets"]))
    # phase from the lock on against the phase of the last 100 blocks, modulo one symbol
    phase = result["phase"]
    swing = np.abs((phase[lock:] - np.mean(phase[-100:]) + 1) % 2 - 1).max() if lock else np.inf
    dut._log.info(f"P={p} {offset_ppm:+.0f} ppm, word path {word_delay} clocks: aid hands over at block {result['handover']}, lock at block {lock} "
                  f"({None if lock is None else lock * 256} symbols), word within 5 ppm from block {settle}, "
                  f"final word {ppm[-1]:+.2f} ppm, largest offset {peak:.2f} samples, final offset {after[-1]:+.2f}, "
                  f"phase after lock within {swing:.3f} samples, slips {result['count']}")
    # a short run needs 40 blocks after the lock to show that no slip follows it
    last_lock = min(200, blocks - 40)
    assert lock is not None and lock <= last_lock, f"no lock by block {last_lock} (lock at {lock})"
    assert result["count"] == 0 and not result["flagged"], f"{result['count']} slips"
    assert settle is not None and settle <= 400
    if blocks >= 800:
        assert abs(after[-1]) <= 1.0, f"offset {after[-1]:+.2f} samples after {blocks} blocks"
    if word_delay:
        assert swing < PHASE_SWING_MAX, f"timing phase swings by {swing:.3f} samples after lock"

    # check that the word stays off its rails and the integrator inside the word range from the
    # handover on, so every PI update applies the recentering term
    if check_range:
        codes = result["codes"]
        railed = int(np.sum((codes == WORD_MAX) | (codes == WORD_MIN)))
        outside = int(np.sum(result["beyond"][result["handover"] - 1:]))
        dut._log.info(f"word at lock {ppm[lock - 1]:+.2f} ppm, words {codes.min() * WORD_PPM:+.1f} to "
                      f"{codes.max() * WORD_PPM:+.1f} ppm, words at a rail {railed}, PI updates with the "
                      f"integrator beyond the word range {outside}")
        assert railed == 0, f"{railed} words at a rail"
        assert outside == 0, f"{outside} PI updates with the integrator beyond the word range"

    # check that a disabled aid makes no update and counts no measurement
    if not aid:
        rounds = max((status >> 24) & 15 for status in result["statuses"])
        aid_shown = sum((status >> 19) & 1 for status in result["statuses"])
        dut._log.info(f"aid cleared: most TR_STATUS.ROUNDS {rounds}, beats with TR_STATUS.AID {aid_shown}")
        assert result["handover"] == 1, f"first PI update at block {result['handover']}, not the first update"
        assert rounds == 0, f"TR_STATUS.ROUNDS reached {rounds} with the aid cleared"
        assert aid_shown == 0, "TR_STATUS.AID set with the aid cleared"


@cocotb.test()
async def ramp(dut):
    """A slow ramp of the clock offset across the range after lock, with no slip."""
    p = params_from_env()["P"]
    blocks = int(os.environ.get("TR_BLOCKS", "1000"))
    hold = 200
    span = 400

    def offset_at(block):
        return -200.0 + 400.0 * min(max(block - hold, 0.0), span) / span

    channel = Channel(p, -200.0, seed=23)
    result = await closed_loop(dut, channel, blocks, ramp=offset_at)
    ppm = result["words"]
    rate = 400.0 / span
    peak = np.max(np.abs(result["offsets"][hold * result["block"]:]))
    dut._log.info(f"P={p} ramp -200 to +200 ppm at {rate:.2f} ppm per block: lock at block {result['lock']}, "
                  f"final word {ppm[-1]:+.2f} ppm, largest offset after lock {peak:.2f} samples, slips {result['count']}")
    assert result["lock"] is not None and result["lock"] <= hold
    assert result["count"] == 0 and not result["flagged"], f"{result['count']} slips"

    # check the word at the end, after the settling time of a pull-in from the end of the ramp
    settle = next((n for n in range(hold + span, len(ppm)) if np.all(np.abs(ppm[n:] + 200.0) < 5)), None)
    dut._log.info(f"word within 5 ppm of the offset from block {settle}, the ramp ending at block {hold + span}")
    assert settle is not None, f"word {ppm[-1]:+.2f} ppm at the end"


@cocotb.test()
async def forced_slip(dut):
    """Beyond the synthesizer range the offset walks to the edge and slips on block boundaries."""
    p = params_from_env()["P"]
    blocks = int(os.environ.get("TR_BLOCKS", "420"))
    offset_ppm = float(os.environ.get("TR_SLIP_PPM", "500"))
    result = await closed_loop(dut, Channel(p, offset_ppm, seed=5), blocks, check_model=True)
    block = result["block"]
    flagged = result["flagged"]
    offsets = result["offsets"]
    statuses = result["statuses"]
    # input beats whose offset jumps by about two samples: a wrap of the elastic range
    # TR_STATUS shows the offset of the beat taken one clock earlier
    jumps = [n - 1 for n in range(1, len(offsets)) if abs(offsets[n] - offsets[n - 1]) > 1.5]
    first_slip = jumps[0] if jumps else None
    dut._log.info(f"slip beats {flagged[:8]}, offset jumps {jumps[:8]}, count {result['count']}")
    assert len(flagged) >= 1
    assert result["count"] == len(flagged)
    assert all(index % block == 0 for index in flagged), "a slip off a block boundary"
    assert flagged == jumps[: len(flagged)], "slip bit on another beat than the offset wrap"
    slip_bits = [(status >> 18) & 1 for status in statuses]
    delay = 1 + (22 + block - 1) // block
    assert not any(slip_bits[:first_slip - (delay + 1) * block]), "TR_STATUS SLIP before the first slip"
    assert slip_bits[-1] == 1, "TR_STATUS SLIP clear after slips"

    # check that the loop holds the phase beyond the range: the offset walks at the residual rate
    # and slips once per symbol of drift
    period = 2.0 / ((offset_ppm - RAIL_PPM) * 1e-6 * 512)
    gaps = np.diff(flagged) / block
    dut._log.info(f"blocks between slips {gaps.tolist()}, expected {period:.1f} at {offset_ppm - RAIL_PPM:.0f} ppm "
                  f"beyond the range")
    assert len(gaps) >= 3, "fewer than four slips"
    assert abs(np.median(gaps) - period) < 0.1 * period, "slip period does not match the residual drift"
