"""Blind acquisition with the adaptation owning the taps."""

import dataclasses

import numpy as np
import pyuvm
from scipy import signal

from zmdv import channel, framing, regs
from zmdv.model import fxp

from .bench import METRO, UNITS, TopTest
from .top_recovery import ACQUIRE_FRAMES, IRQ_DELAY, RecoveryMonitor, check_resume, state_name

SEED_QPSK = 2101
SEED_16QAM = 2601
SEED_SINGULAR = 2701
SEED_OFFSET = 2801
SEED_YLATE = 2901
SEED_SOP = 3001
SEED_CENTERING = 3101
SEED_LEAKAGE = 3201
SEED_BLOCK = 3401

REG_ADAPT_STATUS = regs._DEFAULT["ZM_REG_ADAPT_STATUS"]
REG_ADAPT_ERR = regs._DEFAULT["ZM_REG_ADAPT_ERR"]
REG_ADAPT_CTRL = regs._DEFAULT["ZM_REG_ADAPT_CTRL"]
REG_ADAPT_CENTROID = regs._DEFAULT["ZM_REG_ADAPT_CENTROID"]
RST_ADAPT_CTRL = regs._DEFAULT["ZM_RST_ADAPT_CTRL"]
ADAPT_BLOCK = regs._DEFAULT["ZM_ADAPT_BLOCK"]
ADAPT_LEAK = regs._DEFAULT["ZM_ADAPT_LEAK"]
MU_DD_SHIFT = (regs._DEFAULT["ZM_RST_MU"] >> regs._DEFAULT["ZM_MU_DD"]) & 15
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
        if not self.OUTPUT_LAST:
            self.check_output(state)
        await self.final_checks(state)
        if self.PROBE:
            bench.check_boundaries()
        if self.OUTPUT_LAST:
            self.check_output(state)

    # With OUTPUT_LAST set, the feature and boundary checks run first, so a
    # shortfall of the output still leaves them checked.
    OUTPUT_LAST = False

    def check_output(self, state):
        bench = self.bench
        worst = bench.check_decoder(min_frames=self.RUN_FRAMES - 1)
        snr = bench.output_snr()
        bench.log(f"output SNR X/Y {snr} dB, channel {bench.cfg.snr_db} dB, worst BER {worst:.2e}")
        assert snr is not None, "no whole superframe at the cpr output"
        assert state["mode"] == MODE_DECISION, f"FIR error mode {state['mode']}, not decision directed"
        assert worst <= self.MAX_BER, f"BER {worst:.2e} above {self.MAX_BER:.2e}"
        assert np.all(snr >= bench.cfg.snr_db - self.SNR_MARGIN), \
            f"output SNR more than {self.SNR_MARGIN} dB below the channel"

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


# adaptation features at the top level

CENTERING_START = 6
LEAK_SHIFT = 11
LEAK_TOLERANCE_DB = 0.25
BLOCK_LOG2 = 2


def centroid_fields(word):
    """MOMENT and ENERGY of an ADAPT_CENTROID word."""
    return signed(word, 16), word >> 16


def tap_loads(records, ntaps, start, stop):
    """Clock and complex tap set (4 x NTAPS, 1.0 = 1) of every ad_taps_load in [start, stop)."""
    loads = []
    for clock in range(start, stop):
        rec = records[clock]
        if rec.get("ad_taps_load"):
            re = fxp.unpack(rec["ad_taps_re"], 4 * ntaps, fxp.TAP_W)
            im = fxp.unpack(rec["ad_taps_im"], 4 * ntaps, fxp.TAP_W)
            loads.append((clock, ((re + 1j * im) / regs.TAP_ONE).reshape(4, ntaps)))
    return loads


def regressor_covariance(records, p, ntaps, start, stop):
    """R[m][n] = E[conj(r_m) r_n] of the X and Y regressors of the adaptation lanes, 1.0 = 1."""
    lanes = min(p, 16)
    total = np.zeros((2 * ntaps, 2 * ntaps), dtype=complex)
    count = 0
    for rec in records[start:stop]:
        if not rec.get("mi_reg_valid"):
            continue
        parts = [fxp.unpack(rec[f"mi_reg_{bus}"], lanes * ntaps, fxp.SW).reshape(lanes, ntaps)
                 for bus in ("xi", "xq", "yi", "yq")]
        r = np.concatenate([parts[0] + 1j * parts[1], parts[2] + 1j * parts[3]], axis=1) / regs.SYM_ONE
        total += np.conj(r).T @ r
        count += lanes
    assert count, f"no regressor beat in clocks {start} to {stop}"
    return total / count


def rows(taps):
    """The X row (hxx, hxy) and Y row (hyx, hyy) of a tap set as two vectors."""
    return np.concatenate([taps[0], taps[1]]), np.concatenate([taps[2], taps[3]])


def check_locked_held(records):
    """Sequencer state of every clock and the first LOCKED clock, which must hold to the end."""
    states = np.array([rec["seq_state"] for rec in records])
    locked = np.flatnonzero(states == regs.SEQ_LOCKED)
    assert locked.size, "LOCKED never seen in the probe records"
    left = np.flatnonzero(states[locked[0]:] != regs.SEQ_LOCKED)
    assert not left.size, f"LOCKED left at clock {locked[0] + left[0]}, state {state_name(states[locked[0] + left[0]])}"
    return states, locked[0]


async def check_cause(bench):
    cause = await bench.apb.read_ok(regs.REG_CAUSE)
    count = cause >> CAUSE_COUNT_SHIFT
    bench.log(f"CAUSE 0x{cause:08x}, {count} restarts")
    assert count == 0, f"{count} restarts, CAUSE 0x{cause:08x}"


@pyuvm.test()
class TapCentering(BlindBase):
    """The start taps lie three symbols after the centre; centering in CMA must bring them back with no restart."""

    OUTPUT_LAST = True
    PROBE = True
    PROBE_UNITS = ("mimo", "adapt")
    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=50.0, **METRO)
    SEED = SEED_CENTERING
    FORMAT = framing.QPSK
    MAX_BER = 1e-4
    CLOCKS = 12 * 2048 * 3
    # Take the start set in CMA, because the entry of WAIT from IDLE also
    # pulses seq_clear, which resets taps that the adaptation owns.
    STAGED = True

    async def setup(self):
        bench = self.bench
        await bench.park()
        centre = (bench.ntaps - 1) // 2

        # move the main taps of hxx and hyy six taps towards tap NTAPS - 1
        for f in (0, 3):
            base = regs.WIN_TAP_BASE + 4 * f * regs.TAP_FILTER_STRIDE
            await bench.apb.write_ok(base + 4 * centre, 0)
            await bench.apb.write_ok(base + 4 * (centre + CENTERING_START), tap_word(1.0))
        await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * regs.TAP_PUSH_INDEX, regs.TAP_PUSH_TAPS)
        moment, energy = centroid_fields(await bench.apb.read_ok(REG_ADAPT_CENTROID))
        bench.log(f"start taps {CENTERING_START} taps after the centre, pushed, centroid {moment / energy:+.2f} taps")
        assert moment == CENTERING_START * energy, f"start centroid {moment} / {energy}"

    async def final_checks(self, state):
        bench = self.bench
        expected = CENTERING_START // 2
        assert state["cshift"] == expected, f"CSHIFT {state['cshift']}, expected {expected}"
        await check_cause(bench)
        records = bench.probe.records
        states, lock = check_locked_held(records)

        # every centering shift falls in CMA
        shifts = []
        last = 0
        for clock, rec in enumerate(records):
            value = signed(rec["ad_err"] >> 28, 4)
            if value != last:
                shifts.append((clock, value, int(states[clock])))
                last = value
        bench.log("CSHIFT changes at (clock, value, state) " + ", ".join(map(str, shifts)))
        assert [v for _, v, _ in shifts] == list(range(1, expected + 1)), "CSHIFT did not count up one shift at a time"
        assert all(s == SEQ_CMA for _, _, s in shifts), "a centering shift outside CMA"

        # centroid within two taps of the centre from the last shift to the end
        settled = shifts[-1][0] + 8
        cma_exit = settled + int(np.flatnonzero(states[settled:] != SEQ_CMA)[0])
        worst = 0.0
        for clock in range(settled, len(records)):
            moment, energy = centroid_fields(records[clock]["ad_centroid"])
            assert energy > 0, f"zero tap energy at clock {clock}"
            worst = max(worst, abs(moment) / energy)
            if clock in (cma_exit, len(records) - 1):
                bench.log(f"centroid at clock {clock} ({state_name(states[clock])}): {moment / energy:+.3f} taps")
        bench.log(f"largest centroid from clock {settled} to the end: {worst:.3f} taps, LOCKED from clock {lock}")
        assert worst < 2.0, f"centroid {worst:.3f} taps from the centre, the limit is 2"


@pyuvm.test()
class LeakageInTracking(BlindBase):
    """Leakage turned on in LOCKED; the tap energy must settle where the leakage rule puts it."""

    OUTPUT_LAST = True
    PROBE = True
    PROBE_UNITS = ("adapt",)
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **METRO)
    SEED = SEED_LEAKAGE
    FORMAT = framing.QPSK
    MAX_BER = 1e-4
    REFERENCE_FRAMES = 1
    RUN_FRAMES = 4
    CLOCKS = 14 * 2048 * 3

    async def after_lock(self):
        bench = self.bench
        await bench.run_frames(self.REFERENCE_FRAMES)
        await bench.apb.write_ok(REG_ADAPT_CTRL, RST_ADAPT_CTRL | (LEAK_SHIFT << ADAPT_LEAK))
        bench.log(f"leakage on, LEAK {LEAK_SHIFT}")

    async def final_checks(self, state):
        bench = self.bench
        await check_cause(bench)
        records = bench.probe.records
        states, lock = check_locked_held(records)
        window = bench.beats_per_frame
        leak = [fxp.field(rec["cfg_adapt_ctrl"], ADAPT_LEAK, 4) for rec in records]
        start = leak.index(LEAK_SHIFT)
        end = len(records)
        assert start - window >= lock, "the reference window starts before LOCKED"
        assert end - window - start >= 3 * window, "less than three superframes of settling"

        # no-leakage taps and the taps with leakage, each over one superframe
        before = tap_loads(records, bench.ntaps, start - window, start)
        after = tap_loads(records, bench.ntaps, end - window, end)
        assert len(before) > window // 2 and len(after) > window // 2, "too few tap loads in a window"

        # The rule acc -= acc / 2^L per block, with the LMS step 2^-MU_DD on the
        # block mean of e conj(r), settles each row at (R + g I)^-1 p with
        # g = 2^(MU_DD - L). Without leakage p = R w0, so the prediction is
        # (R + g I)^-1 R w0 for every tap set of the reference window.
        gain = 2.0 ** (MU_DD_SHIFT - LEAK_SHIFT)
        covariance = regressor_covariance(records, bench.p, bench.ntaps, end - window, end)
        operator = np.linalg.solve(covariance + gain * np.eye(covariance.shape[0]), covariance)

        def energy(taps):
            return float(sum(np.sum(np.abs(row) ** 2) for row in rows(taps)))

        no_leak = np.mean([energy(t) for _, t in before])
        predicted = np.mean([sum(np.sum(np.abs(operator @ row) ** 2) for row in rows(t)) for _, t in before])
        seen = np.mean([energy(t) for _, t in after])
        eigen = np.linalg.eigvalsh(covariance)
        bench.log(f"regressor eigenvalues {eigen.min():.4f} to {eigen.max():.4f}, g = {gain:.5f}")
        bench.log(f"tap energy: no leakage {10 * np.log10(no_leak):+.3f} dB, predicted with leakage "
                  f"{10 * np.log10(predicted):+.3f} dB, seen {10 * np.log10(seen):+.3f} dB")
        change = 10 * np.log10(predicted / no_leak)
        error = 10 * np.log10(seen / predicted)
        assert abs(change) > 2 * LEAK_TOLERANCE_DB, \
            f"predicted change {change:+.3f} dB too small for a tolerance of {LEAK_TOLERANCE_DB} dB"
        assert abs(error) <= LEAK_TOLERANCE_DB, \
            f"tap energy {error:+.3f} dB from the prediction, tolerance {LEAK_TOLERANCE_DB} dB"


@pyuvm.test()
class LongBlocks(BlindBase):
    """16QAM acquired blind with FIR blocks of four beats through CMA, RDE and DD."""

    OUTPUT_LAST = True
    PROBE = True
    PROBE_UNITS = ("mimo", "adapt")
    CHANNEL = channel.ChannelConfig(snr_db=22.0, **METRO)
    SEED = SEED_BLOCK
    FORMAT = framing.QAM16
    MAX_BER = 1e-3
    LOCK_FRAMES = 6
    CLOCKS = 14 * 2048 * 3

    async def setup(self):
        bench = self.bench
        await bench.park()
        value = RST_ADAPT_CTRL | (BLOCK_LOG2 << ADAPT_BLOCK)
        await bench.apb.write_ok(REG_ADAPT_CTRL, value)
        seen = await bench.apb.read_ok(REG_ADAPT_CTRL)
        assert seen == value, f"ADAPT_CTRL reads 0x{seen:08x}, written 0x{value:08x}"
        bench.log(f"FIR blocks of {1 << BLOCK_LOG2} beats")

    async def final_checks(self, state):
        bench = self.bench
        await check_cause(bench)
        records = bench.probe.records
        states, lock = check_locked_held(records)

        # the FIR writes once a block in every mode, and exactly so in LOCKED, where no beat is missing
        loads = tap_loads(records, bench.ntaps, 0, len(records))
        clocks = np.array([c for c, _ in loads])
        spacing = np.diff(clocks)
        step = 1 << BLOCK_LOG2
        for mode in (SEQ_CMA, regs._DEFAULT["ZM_SEQ_RDE"], regs._DEFAULT["ZM_SEQ_DD"], regs.SEQ_LOCKED):
            inside = spacing[(states[clocks[1:]] == mode) & (states[clocks[:-1]] == mode)]
            assert inside.size, f"no FIR write in {state_name(mode)}"
            values, counts = np.unique(inside, return_counts=True)
            bench.log(f"{state_name(mode)}: {inside.size + 1} tap loads, spacing " +
                      ", ".join(f"{v}: {c}" for v, c in zip(values, counts)))
            assert values[np.argmax(counts)] == step, f"tap loads in {state_name(mode)} not {step} clocks apart"
        locked = spacing[states[clocks[:-1]] == regs.SEQ_LOCKED]
        assert np.all(locked == step), f"tap loads in LOCKED {sorted(set(locked.tolist()))} clocks apart"
