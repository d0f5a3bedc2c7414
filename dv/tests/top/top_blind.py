"""Blind acquisition with the adaptation owning the taps."""

import dataclasses

import numpy as np
import pyuvm
from scipy import signal

from zmdv import channel, framing, regs

from .bench import METRO, UNITS, TopTest
from .top_recovery import ACQUIRE_FRAMES, IRQ_DELAY, RecoveryMonitor, check_resume, state_name

SEED_QPSK = 2101
SEED_16QAM = 2601
SEED_SINGULAR = 2701
SEED_OFFSET = 2801
SEED_YLATE = 2901
SEED_SOP = 3001

REG_ADAPT_STATUS = regs._DEFAULT["ZM_REG_ADAPT_STATUS"]
REG_ADAPT_ERR = regs._DEFAULT["ZM_REG_ADAPT_ERR"]
CAUSE_SINGULAR = regs._DEFAULT["ZM_CAUSE_SINGULAR"]
IRQ_SINGULAR = 1 << regs._DEFAULT["ZM_IRQ_SINGULAR"]
MODE_DECISION = 3
SEQ_CMA = regs._DEFAULT["ZM_SEQ_CMA"]
CAUSE_STATE_SHIFT = regs._DEFAULT["ZM_CAUSE_STATE"]
CAUSE_COUNT_SHIFT = regs._DEFAULT["ZM_CAUSE_COUNT"]
SOP_1MRAD = channel.ChannelConfig.sop_rate_from_rad_s(1e6)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def tap_word(value):
    re = int(round(value.real * regs.TAP_ONE))
    im = int(round(value.imag * regs.TAP_ONE))
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


class RotationBeforeDgd(channel.OpticalChannel):
    """Optical channel whose SOP rotation acts at the transmitter side of the DGD."""

    def __init__(self, cfg, transmitter, rng, rate):
        super().__init__(dataclasses.replace(cfg, sop_rate=0.0), transmitter, rng)
        self.rate = rate
        self.symbol_start = 0

    def next_block(self):
        frame = self.tx.next_frame()
        self.frames.append(frame)
        angle = self.rate * (self.symbol_start + np.arange(framing.SF_LEN))
        self.symbol_start += framing.SF_LEN
        c, s = np.cos(angle), np.sin(angle)
        x, y = frame.symbols
        rotated = np.stack([c * x - s * y, s * x + c * y])
        upsampled = np.zeros((2, 2 * framing.SF_LEN), dtype=complex)
        upsampled[:, 0::2] = rotated
        padded = np.concatenate([self.history, upsampled], axis=1)
        self.history = padded[:, -(channel.TX_TAPS - 1):]
        out = np.zeros_like(upsampled)
        for row in range(2):
            for col in range(2):
                out[row] += signal.oaconvolve(padded[col], self.fir[row, col], mode="valid")
        n = self.grid_start + np.arange(out.shape[1])
        self.grid_start += out.shape[1]
        cfg = self.cfg

        # apply carrier offset and laser phase noise
        phase = cfg.initial_phase + 2.0 * np.pi * cfg.freq_offset * n / 2.0
        if cfg.linewidth_ts:
            steps = self.rng.normal(0.0, np.sqrt(np.pi * cfg.linewidth_ts), n.size)
            walk = self.phase_noise + np.cumsum(steps)
            self.phase_noise = walk[-1]
            phase = phase + walk
        out = out * np.exp(1j * phase)[None, :]

        # apply hybrid IQ imbalance
        lanes = np.empty((4, out.shape[1]))
        for pol in range(2):
            gain = 10.0 ** (cfg.iq_gain_db[pol] / 20.0)
            angle = np.deg2rad(cfg.iq_phase_deg[pol])
            re, im = out[pol].real, out[pol].imag
            lanes[2 * pol] = re
            lanes[2 * pol + 1] = gain * (np.cos(angle) * im + np.sin(angle) * re)
        return lanes


async def blind_acquire(bench, frames=4, staged=False):
    """Load the CD bank, commit it with the format, give the taps to the adaptation and wait for lock.

    With staged set, the sequencer starts with the host taps and the
    adaptation takes them once the sequencer has passed WAIT, so that no
    restart clears a start set written by the test.
    """
    await bench.check_id()
    await bench.park()
    await bench.load_cd_bank(1)
    await bench.commit({regs.REG_SH_CD_BANK: 1, regs.REG_SH_FORMAT: bench.fmt}, ahead=2)
    if not staged:
        await bench.enable(adapt=True)
        return await bench.wait_lock(frames)
    start = bench.adc.beats
    await bench.enable(adapt=False)
    while True:
        _, state = await bench.status()
        if SEQ_CMA <= state <= regs.SEQ_LOCKED:
            break
        assert bench.adc.beats - start < bench.beats_per_frame, f"sequencer still in state {state}"
    await bench.apb.write_ok(regs.REG_CTRL, regs.CTRL_SEQ_EN | regs.CTRL_ADAPT_EN)
    bench.log(f"adaptation takes the taps in sequencer state {state}")
    return await bench.wait_lock(frames)


async def adapt_state(bench):
    """ADAPT_STATUS and ADAPT_ERR fields, logged."""
    status = await bench.apb.read_ok(REG_ADAPT_STATUS)
    err = await bench.apb.read_ok(REG_ADAPT_ERR)
    fields = {
        "singular": (status >> 1) & 1,
        "yshift": signed(status >> 4, 4),
        "det": status >> 16,
        "power": err & 0xFFFF,
        "count": (err >> 16) & 0xFF,
        "mode": (err >> 24) & 3,
        "cshift": signed(err >> 28, 4),
    }
    bench.log("adaptation: " + ", ".join(f"{k} {v}" for k, v in fields.items()))
    return fields


class ReseedMonitor(RecoveryMonitor):
    """RecoveryMonitor that also records the clock and state of every seq_reseed pulse."""

    def __init__(self, dut, decoder):
        super().__init__(dut, decoder)
        self.reseed = dut.seq_reseed
        self.reseeds = []
        self.recording = True

    def sample(self):
        super().sample()
        if int(self.reseed.value):
            self.reseeds.append((self.decoder.clock, int(self.state.value)))


class BlindBase(TopTest):
    """Reset to lock with no host-loaded taps, then two superframes of traffic."""

    CLOCKS = 10 * 2048 * 3
    PROBE = False
    RUN_FRAMES = 2
    MAX_BER = 1e-3
    SNR_MARGIN = 1.5

    async def setup(self):
        pass

    STAGED = False

    async def body(self):
        bench = self.bench
        await self.setup()
        await blind_acquire(bench, frames=self.LOCK_FRAMES, staged=self.STAGED)
        await self.after_lock()
        await bench.run_frames(self.RUN_FRAMES + 0.2)
        state = await adapt_state(bench)
        worst = bench.check_decoder(min_frames=self.RUN_FRAMES - 1)
        snr = bench.output_snr()
        bench.log(f"output SNR X/Y {snr} dB, channel {bench.cfg.snr_db} dB, worst BER {worst:.2e}")
        assert snr is not None, "no whole superframe at the cpr output"
        assert state["mode"] == MODE_DECISION, f"FIR error mode {state['mode']}, not decision directed"
        assert worst <= self.MAX_BER, f"BER {worst:.2e} above {self.MAX_BER:.2e}"
        assert np.all(snr >= bench.cfg.snr_db - self.SNR_MARGIN), \
            f"output SNR more than {self.SNR_MARGIN} dB below the channel"
        await self.final_checks(state)
        if self.PROBE:
            bench.check_boundaries()

    LOCK_FRAMES = 4

    async def after_lock(self):
        pass

    async def final_checks(self, state):
        pass


@pyuvm.test()
class BlindQpsk(BlindBase):
    """QPSK at 20 dB on the metro channel, acquired blind from reset, with zm_adapt checked against its model."""

    PROBE = True
    PROBE_UNITS = ("adapt",)
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_QPSK
    FORMAT = framing.QPSK
    MAX_BER = 1e-4


@pyuvm.test()
class Blind16qam(BlindBase):
    """16QAM at 22 dB on the metro channel, acquired blind from reset, with zm_adapt checked against its model."""

    PROBE = True
    PROBE_UNITS = ("adapt",)
    CHANNEL = channel.ChannelConfig(snr_db=22.0, **METRO)
    SEED = SEED_16QAM
    FORMAT = framing.QAM16
    MAX_BER = 1e-3


@pyuvm.test()
class SingularRecovered(BlindBase):
    """Both outputs start on the X input; the unit must detect it, re-seed and lock without a host write."""

    PROBE = True
    PROBE_UNITS = ("adapt",)
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_SINGULAR
    FORMAT = framing.QPSK
    LOCK_FRAMES = 6
    STAGED = True
    CLOCKS = 12 * 2048 * 3
    MAX_BER = 1e-4

    async def setup(self):
        bench = self.bench
        await bench.park()
        centre = (bench.ntaps - 1) // 2

        # put hxx and hyx on X, zero the Y column
        for f in range(4):
            for n in range(bench.ntaps):
                value = 1.0 if (f in (0, 2) and n == centre) else 0.0
                await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * (f * regs.TAP_FILTER_STRIDE + n), tap_word(value))
        await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * regs.TAP_PUSH_INDEX, regs.TAP_PUSH_TAPS)
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, 0xFFFFFFFF)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_SINGULAR)
        self.monitor = ReseedMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(self.monitor)
        bench.log("singular start: hxx and hyx on the X input, pushed")

    async def final_checks(self, state):
        bench = self.bench
        monitor = self.monitor
        irq = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        code = cause & regs.CAUSE_CODE_MASK
        left = (cause >> CAUSE_STATE_SHIFT) & ((1 << regs.SEQ_W) - 1)
        count = cause >> CAUSE_COUNT_SHIFT
        bench.log(f"IRQ_STATUS 0x{irq:08x}, CAUSE 0x{cause:08x} (code {code}, left {state_name(left)}, count {count}), "
                  f"re-seeds at (clock, state) {monitor.reseeds}")
        assert irq & IRQ_SINGULAR, "no singularity restart was reported"
        assert not state["singular"], "the response is still singular"

        # every restart was a singularity, restarting at CMA with a re-seed
        assert monitor.reseeds, "no seq_reseed pulse"
        assert all(s == SEQ_CMA for _, s in monitor.reseeds), "a re-seed outside CMA"
        assert code == CAUSE_SINGULAR, f"cause code {code}, expected {CAUSE_SINGULAR}"
        assert count == len(monitor.reseeds), f"{count} restarts for {len(monitor.reseeds)} re-seeds"
        restart = monitor.reseeds[0][0]
        rises = [c for c in monitor.irq_rises if c >= restart - IRQ_DELAY]
        assert rises and rises[0] - restart <= IRQ_DELAY, \
            f"irq rises at {rises[:1]}, expected within {IRQ_DELAY} clocks of the restart at {restart}"

        # relock within the acquisition bound of the last restart, and resume on symbol 0
        last = monitor.reseeds[-1][0]
        locks = [c for c, s in monitor.changes if s == regs.SEQ_LOCKED and c > last]
        assert locks, "no LOCKED after the last re-seed"
        relock = locks[0]
        bench.log(f"relocked {(relock - last) / bench.beats_per_frame:.2f} superframes after the last re-seed")
        assert relock - last <= ACQUIRE_FRAMES * bench.beats_per_frame, \
            f"relock {relock - last} clocks after the re-seed, bound {ACQUIRE_FRAMES} superframes"
        check_resume(bench, monitor, relock)


@pyuvm.test()
class YOutputLate(BlindBase):
    """The Y row starts one symbol late; sync and adapt must shift it back without a host write."""

    PROBE = True
    PROBE_UNITS = ("adapt",)
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_YLATE
    FORMAT = framing.QPSK
    LOCK_FRAMES = 6
    STAGED = True
    CLOCKS = 12 * 2048 * 3
    MAX_BER = 1e-4

    async def setup(self):
        bench = self.bench
        await bench.park()
        centre = (bench.ntaps - 1) // 2

        # delay hyy by two T/2 taps, one symbol
        for f, n in ((0, centre), (3, centre + 2)):
            await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * (f * regs.TAP_FILTER_STRIDE + n), tap_word(1.0))
        await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * (3 * regs.TAP_FILTER_STRIDE + centre), 0)
        await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * regs.TAP_PUSH_INDEX, regs.TAP_PUSH_TAPS)
        bench.log("Y late start: hyy main tap two taps after hxx, pushed")

    async def final_checks(self, state):
        assert state["yshift"] == 1, f"net Y row shift {state['yshift']}, expected 1"


class AlignmentOffset(BlindBase):
    """16QAM whose superframe starts on lane OFFSET of the mimo input window."""

    CHANNEL = channel.ChannelConfig(snr_db=22.0, **METRO)
    SEED = SEED_OFFSET
    FORMAT = framing.QAM16
    OFFSET = 0
    MAX_BER = 1e-3
    SNR_MARGIN = 2.0
    PROBE_UNITS = ("mimo", "adapt", "sync", "demap")

    async def setup(self):
        # move the stream by whole symbols against the beat grid
        self.bench.adc.flush()
        self.bench.link.adc.jump(2 * self.OFFSET)
        self.bench.log(f"stream moved by {self.OFFSET} symbols")


# Replay every boundary at one offset, the only blind case that does, and
# the units that see the window alignment at the others.
FULL_REPLAY_OFFSET = 3

for _offset in range(8):
    _name = f"AlignmentOffset{_offset}"
    _fields = {"OFFSET": _offset}
    if _offset == FULL_REPLAY_OFFSET:
        _fields["PROBE_UNITS"] = UNITS
    globals()[_name] = pyuvm.test()(type(_name, (AlignmentOffset,), _fields))


class SopRotation(BlindBase):
    """16QAM at 18 dB with SOP rotation at 1 Mrad/s on one side of the DGD."""

    CHANNEL = channel.ChannelConfig(snr_db=18.0, linewidth_ts=2e-5, freq_offset=0.08, cd_ps_nm=500.0,
                                    dgd=0.25, jones_theta=0.4, jones_phi=0.2, sop_rate=SOP_1MRAD)
    SEED = SEED_SOP
    FORMAT = framing.QAM16
    MAX_BER = 2e-2
    SNR_MARGIN = 1.2
    RUN_FRAMES = 3
    CLOCKS = 12 * 2048 * 3
    PROBE_UNITS = ("mimo", "adapt")


@pyuvm.test()
class SopAfterDgd(SopRotation):
    pass


@pyuvm.test()
class SopBeforeDgd(SopRotation):

    def build_phase(self):
        super().build_phase()
        link = self.bench.link
        optical = RotationBeforeDgd(self.CHANNEL, link.tx, np.random.default_rng(self.SEED + 2), SOP_1MRAD)
        link.optical = optical
        link.adc.optical = optical
