"""Monitoring and capture at the top level: capture records, triggers, pilot SNR and EVM, training BER."""

import dataclasses

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles
from pyuvm import ConfigDB

from zmdv import channel, coeffs, env, float_rx, framing, regs
from zmdv.model import mon as mon_model
from zmdv.synth import SynthModel

from .bench import METRO, Bench, TopTest

SEED_CAPTURE_HOST = 9101
SEED_CAPTURE_ARM_TRIGGER = 9102
SEED_CAPTURE_LOS = 9103
SEED_CAPTURE_COMMIT = 9104
SEED_CAPTURE_SYMBOL = 9105
SEED_CAPTURE_SLIP = 9106
SEED_CAPTURE_LOL = 9107
SEED_PILOT_SNR = 9201
SEED_TRAINING_BER = 9202

NAMES = regs.load()
REG = {name: NAMES[f"ZM_REG_MON_{name}"] for name in (
    "MEAS", "SNR_X", "SNR_Y", "EVM", "MSE_X", "MSE_Y", "MEAS_STATUS", "BER_X", "BER_Y", "BER_BITS",
    "FREQ_COARSE", "FREQ_FINE", "CAP_CTRL", "CAP_CMD", "CAP_STATUS", "CAP_FRAME", "STATUS")}
WINDOW_BASE = 0x4000
ENTRIES = 4096
IRQ_CAPTURE = 1 << NAMES["ZM_IRQ_CAPTURE"]
CMD_ARM, CMD_TRIGGER, CMD_ABORT = 1, 2, 4
SOURCE_RAW, SOURCE_SYMBOL = 0, 1
EN_LOL, EN_SLIP, EN_LOS, EN_COMMIT = 1 << 4, 1 << 5, 1 << 6, 1 << 7
CAUSE_HOST, CAUSE_LOL, CAUSE_SLIP, CAUSE_LOS, CAUSE_COMMIT = 1, 2, 3, 4, 5
QUIET = dict(cd_ps_nm=300.0, dgd=0.1, jones_theta=0.3)


class ClockLog:
    """Per-clock counts of driven ADC beats and cpr output beats, and the clocks of the trigger events."""

    EVENTS = ("mo_los", "mo_watchdog", "mo_lol", "dm_tok", "cp_uncorrectable")

    def __init__(self, bench):
        dut = bench.dut
        self.bench = bench
        self.clock = -1
        self.adc_beats = []
        self.cp_beats = []
        self.handles = {name: getattr(dut, name) for name in self.EVENTS if hasattr(dut, name)}
        self.previous = {name: 0 for name in self.handles}
        self.rises = {name: [] for name in self.handles}
        self.cmd_clocks = []
        self.apb = (dut.psel, dut.penable, dut.pwrite, dut.paddr)
        self.in_access = False

    def sample(self):
        self.clock += 1
        self.adc_beats.append(self.bench.adc.beats)
        symbols = self.bench.symbols
        self.cp_beats.append(len(symbols.beats) if symbols is not None else 0)
        for name, handle in self.handles.items():
            value = int(handle.value)
            if value and (name == "dm_tok" or not self.previous[name]):
                self.rises[name].append(self.clock)
            self.previous[name] = value

        # the first access clock of a MON_CAP_CMD write
        psel, penable, pwrite, paddr = (int(h.value) for h in self.apb)
        access = psel and penable
        if access and not self.in_access and pwrite and paddr == REG["CAP_CMD"]:
            self.cmd_clocks.append(self.clock)
        self.in_access = bool(access)

    def first_after(self, name, clock):
        return next((c for c in self.rises[name] if c >= clock), None)


class MonTest(TopTest):
    """Capture helpers on top of the shared bench."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **QUIET)
    # A record read takes about 33,000 clocks (4,096 APB reads).
    CLOCKS = 60000
    PRE = 0
    GAP_RATE = 0.0

    def make_gaps(self):
        return env.GapPlan(rate=self.GAP_RATE, seed=self.SEED)

    def build_phase(self):
        # Only zm_mon is probed, which keeps the run near the simulator's speed.
        self.bench = Bench(cocotb.top, self.CHANNEL, self.SEED, self.FORMAT, self.make_gaps(),
                           probe_units=("mon",), name=type(self).__name__)
        ConfigDB().set(None, "*", "BENCH", self.bench)
        self.env = env.TopEnv("env", self)

    def detach_decoder(self):
        """Stop the decoder model where the test breaks the link on purpose."""
        self.bench.adc.decoder = None

    async def body(self):
        bench = self.bench
        bench.adc.keep_record = True
        self.record_start = bench.adc.beats
        self.log = ClockLog(bench)
        bench.adc.monitors.append(self.log)
        self.rows = ENTRIES // (2 * bench.p)
        await bench.check_id()
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, IRQ_CAPTURE)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_CAPTURE)
        await self.scenario()

    async def scenario(self):
        raise NotImplementedError

    async def command(self, bits):
        await self.bench.apb.write_ok(REG["CAP_CMD"], bits)
        return self.log.cmd_clocks[-1]

    async def arm(self, ctrl, trigger=False):
        await self.bench.apb.write_ok(regs.REG_IRQ_STATUS, IRQ_CAPTURE)
        await self.bench.apb.write_ok(REG["CAP_CTRL"], ctrl)
        clock = await self.command(CMD_ARM | (CMD_TRIGGER if trigger else 0))
        status = await self.bench.apb.read_ok(REG["CAP_STATUS"])
        self.bench.log(f"capture armed in clock {clock}, CAP_CTRL 0x{ctrl:08x}, status 0x{status:08x}")
        assert status & 3 in (1, 2, 3), f"capture not armed, status 0x{status:08x}"
        return clock

    async def refused_while_running(self):
        """A window read before DONE and any window write are refused."""
        apb = self.bench.apb
        result = await apb.read(WINDOW_BASE + 4 * 5)
        assert result.slverr and result.data == 0, f"window read before DONE: slverr {result.slverr}, 0x{result.data:08x}"
        result = await apb.write(WINDOW_BASE, 0x1234_5678)
        assert result.slverr, "window write accepted"

    async def wait_done(self, clocks):
        bench = self.bench
        for _ in range(clocks // 64 + 1):
            status = await bench.apb.read_ok(REG["CAP_STATUS"])
            if status & 3 == 3:
                break
            await ClockCycles(bench.dut.clk, 64)
        else:
            raise AssertionError(f"capture not DONE within {clocks} clocks, status 0x{status:08x}")
        mon_status = await bench.apb.read_ok(REG["STATUS"])
        irq = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"capture DONE: CAP_STATUS 0x{status:08x}, MON_STATUS 0x{mon_status:08x}, IRQ_STATUS 0x{irq:08x}")
        assert mon_status >> 24 & 1, "MON_STATUS.CAPTURE low in DONE"
        assert irq & IRQ_CAPTURE, "no CAPTURE interrupt"
        assert int(bench.dut.irq.value), "irq low with CAPTURE enabled and pending"
        return {"state": status & 3, "source": status >> 2 & 1, "missed": status >> 3 & 1,
                "cause": status >> 4 & 7, "k": status >> 16 & 0x1FF}

    async def read_record(self):
        apb = self.bench.apb
        words = []
        for index in range(ENTRIES):
            result = await apb.read(WINDOW_BASE + 4 * index)
            assert not result.slverr, f"window read {index} refused in DONE"
            words.append(result.data)
            if index % 1024 == 1023:
                self.bench.log(f"read {index + 1} capture words")
        return np.array(words, dtype=np.int64).reshape(self.rows, -1)

    def check_raw(self, words, trigger_beat, k):
        """The record equals the driven ADC beats trigger_beat - k onward, sample for sample."""
        bench = self.bench
        sent = bench.adc.record
        first = trigger_beat - k - self.record_start
        assert first >= 0 and first + self.rows <= len(sent), f"record beats {first}.. not all driven"
        mismatches = 0
        for row in range(self.rows):
            lanes = sent[first + row]
            expected = np.zeros(2 * bench.p, dtype=np.int64)
            for index in range(4):
                expected |= (lanes[index].astype(np.int64) & 0xFF) << (8 * index)
            if not np.array_equal(words[row], expected):
                if mismatches < 4:
                    column = int(np.flatnonzero(words[row] != expected)[0])
                    bench.log(f"record beat {row} (ADC beat {first + row}) entry {column}: "
                              f"expected 0x{int(expected[column]):08x}, seen 0x{int(words[row][column]):08x}")
                mismatches += 1
        assert mismatches == 0, f"{mismatches} of {self.rows} record beats differ from the driven ADC beats"
        bench.log(f"raw record equals ADC beats {first} to {first + self.rows - 1}, trigger beat {trigger_beat}")

    def check_symbols(self, words, trigger_beat, k):
        """The record equals the cpr output beats trigger_beat - k onward; return the trigger beat's tag."""
        bench = self.bench
        beats = bench.symbols.beats
        first = trigger_beat - k
        assert first >= 0 and first + self.rows <= len(beats), f"record beats {first}.. not all seen at cpr"
        mismatches = 0
        for row in range(self.rows):
            buses, _ = beats[first + row]
            lanes = [channel.unpack_bus(bus, bench.p, 12) for bus in buses]
            expected = np.concatenate([(lanes[2 * pol] & 0xFFFF) | ((lanes[2 * pol + 1] & 0xFFFF) << 16)
                                       for pol in range(2)])
            if not np.array_equal(words[row], expected):
                if mismatches < 4:
                    column = int(np.flatnonzero(words[row] != expected)[0])
                    bench.log(f"record beat {row} (cpr beat {first + row}) entry {column}: "
                              f"expected 0x{int(expected[column]):08x}, seen 0x{int(words[row][column]):08x}")
                mismatches += 1
        assert mismatches == 0, f"{mismatches} of {self.rows} record beats differ from the cpr output"
        bench.log(f"symbol record equals cpr beats {first} to {first + self.rows - 1}, trigger beat {trigger_beat}")
        return beats[trigger_beat][1]

    def check_probe(self):
        """Bit-exact check of zm_mon against its model on the probed records."""
        bench = self.bench
        mismatch, summary, _ = mon_model.check(bench.probe.records, bench.p, bench.ntaps, bench.nphases)
        bench.log(f"mon model: events compared {summary}")
        assert mismatch is None, f"mon model: {mismatch}"


class RawCapture(MonTest):
    """Raw capture with a host trigger after random gaps; the record equals the driven samples."""

    SEED = SEED_CAPTURE_HOST
    GAP_RATE = 0.2
    PRE = 100
    CLOCKS = 100000

    async def scenario(self):
        bench = self.bench
        await ClockCycles(bench.dut.clk, 200)
        await self.arm(SOURCE_RAW | (self.PRE << 16))
        await ClockCycles(bench.dut.clk, 300)
        await self.refused_while_running()
        clock = await self.command(CMD_TRIGGER)
        trigger_beat = self.log.adc_beats[clock]
        status = await self.wait_done(4 * self.rows)
        assert status == {"state": 3, "source": 0, "missed": 0, "cause": CAUSE_HOST, "k": self.PRE}, status
        words = await self.read_record()
        self.check_raw(words, trigger_beat, self.PRE)

        # a second trigger is ignored and flagged; ARM restarts the capture empty
        await self.arm(SOURCE_RAW | (self.PRE << 16), trigger=True)
        arm_clock = self.log.cmd_clocks[-1]
        await self.command(CMD_TRIGGER)
        status = await self.wait_done(4 * self.rows)
        assert status["k"] == 0 and status["missed"] == 1 and status["cause"] == CAUSE_HOST, status
        self.check_raw(await self.read_record(), self.log.adc_beats[arm_clock], 0)
        self.check_probe()


@pyuvm.test()
class CaptureRawHost(RawCapture):
    pass


@pyuvm.test()
class CaptureRawLos(MonTest):
    """The input turns all-zero; the rise of LOS triggers a raw record with 64 beats before it."""

    SEED = SEED_CAPTURE_LOS
    PRE = 64

    async def scenario(self):
        bench = self.bench
        await ClockCycles(bench.dut.clk, 4000)
        mon_status = await bench.apb.read_ok(REG["STATUS"])
        assert not mon_status & 1, f"LOS high on the signal, MON_STATUS 0x{mon_status:08x}"
        arm_clock = await self.arm(SOURCE_RAW | EN_LOS | (self.PRE << 16))
        await ClockCycles(bench.dut.clk, 400)
        self.detach_decoder()
        bench.adc.flush()
        bench.link.adc.mode = "zero"
        zero_from = bench.adc.beats
        bench.log(f"ADC input all-zero from beat {zero_from}")
        status = await self.wait_done(12000 + 4 * self.rows)
        rise = min(c for name in ("mo_los", "mo_watchdog") for c in self.log.rises.get(name, []) if c > arm_clock)
        trigger_beat = self.log.adc_beats[rise]
        bench.log(f"LOS rose in clock {rise}, trigger beat {trigger_beat}")
        assert status["cause"] == CAUSE_LOS and status["k"] == self.PRE and status["missed"] == 0, status
        words = await self.read_record()
        self.check_raw(words, trigger_beat, self.PRE)
        assert trigger_beat > zero_from, "LOS before the input went to zero"
        bench.link.adc.mode = "signal"
        self.check_probe()


@pyuvm.test()
class CaptureRawCommit(MonTest):
    """A commit applied unlocked triggers a raw record when it is done."""

    SEED = SEED_CAPTURE_COMMIT
    PRE = 255

    async def scenario(self):
        bench = self.bench
        await bench.park()
        arm_clock = await self.arm(SOURCE_RAW | EN_COMMIT | (self.PRE << 16))
        await bench.commit({regs.REG_SH_FORMAT: framing.QPSK}, ahead=1)
        status = await self.wait_done(8 * self.rows)
        done = self.log.first_after("dm_tok", arm_clock)
        assert done is not None, "dm_tok not seen"
        trigger_beat = self.log.adc_beats[done]
        assert status["cause"] == CAUSE_COMMIT and status["missed"] == 0, status
        assert status["k"] == min(self.PRE, self.rows - 1), status
        self.check_raw(await self.read_record(), trigger_beat, status["k"])
        self.check_probe()


@pyuvm.test()
class CaptureSymbolHost(MonTest):
    """A symbol record equals the cpr output stream; CAP_FRAME holds the tags of the trigger beat."""

    SEED = SEED_CAPTURE_SYMBOL
    PRE = 30
    GAP_RATE = 0.1

    async def scenario(self):
        bench = self.bench
        await ClockCycles(bench.dut.clk, 2000)
        assert bench.symbols.beats, "no cpr output beat"
        await self.arm(SOURCE_SYMBOL | (self.PRE << 16))
        await ClockCycles(bench.dut.clk, 200)
        clock = await self.command(CMD_TRIGGER)
        trigger_beat = self.log.cp_beats[clock]
        status = await self.wait_done(6 * self.rows)
        assert status == {"state": 3, "source": 1, "missed": 0, "cause": CAUSE_HOST, "k": self.PRE}, status
        tag = self.check_symbols(await self.read_record(), trigger_beat, self.PRE)
        frame_word = await bench.apb.read_ok(REG["CAP_FRAME"])
        expected = ((tag >> regs.TAG_SF) & 0xFFFF) | (((tag >> regs.TAG_BEAT) & 0xFFF) << 16)
        assert frame_word == expected, f"CAP_FRAME 0x{frame_word:08x}, trigger beat tags 0x{expected:08x}"
        self.check_probe()


@pyuvm.test()
class CaptureSlip(MonTest):
    """A half-turn phase step after lock is an uncorrectable cpr slip, which triggers a symbol record around it."""

    SEED = SEED_CAPTURE_SLIP
    PRE = 16
    # a step in the middle of a block, well away from the training
    STEP_SYMBOL = 5000
    CLOCKS = 12 * 2048 * 3

    async def scenario(self):
        bench = self.bench
        await bench.acquire(frames=4)
        arm_clock = await self.arm(SOURCE_SYMBOL | EN_SLIP | (self.PRE << 16))
        self.detach_decoder()

        # step the carrier phase by half a turn in a superframe not yet sent
        frame = len(bench.link.optical.frames) + 1
        bench.cfg.phase_steps = ((frame * framing.SF_LEN + self.STEP_SYMBOL, np.pi),)
        bench.log(f"half-turn phase step at symbol {self.STEP_SYMBOL} of sent superframe {frame}")
        status = await self.wait_done(4 * 2048 * 2)
        pulses = [c for c in self.log.rises.get("cp_uncorrectable", []) if c > arm_clock]
        assert pulses, "no uncorrectable slip after ARM"
        bench.log(f"uncorrectable slip in clock {pulses[0]}, CAP_STATUS cause {status['cause']}")
        assert status["cause"] == CAUSE_SLIP and status["missed"] == 0, status
        assert status["k"] == self.PRE, status
        trigger_beat = self.log.cp_beats[pulses[0]]
        words = await self.read_record()
        self.check_symbols(words, trigger_beat, status["k"])
        self.check_step_in_record(trigger_beat, status["k"], frame)
        cpr_status = await bench.apb.read_ok(NAMES["ZM_REG_CPR_STATUS"])
        bench.log(f"CPR_STATUS 0x{cpr_status:08x}")
        self.check_probe()

    def check_step_in_record(self, trigger_beat, k, frame):
        """The record starts on the sent symbols before the step and holds the beat of the step."""
        bench = self.bench
        p = bench.p
        first = trigger_beat - k
        step_beat = self.STEP_SYMBOL // p
        beats = bench.symbols.beats[first:first + self.rows]
        positions = [(word >> regs.TAG_BEAT) & ((1 << regs.BEAT_W) - 1) for _, word in beats]
        assert step_beat in positions, f"beat {step_beat} of the step is not in the record ({positions[0]} on)"
        sent = bench.link.optical.frames[frame].symbols
        before = range(positions.index(step_beat))
        assert before, "no beat of the record is ahead of the step"
        errors = 0
        for row in before:
            buses, _ = beats[row]
            lanes = [channel.unpack_bus(bus, p, 12) for bus in buses]
            symbols = slice(positions[row] * p, positions[row] * p + p)
            for pol in range(2):
                expected = sent[pol, symbols]
                errors += int(np.sum((lanes[2 * pol] < 0) != (expected.real < 0)))
                errors += int(np.sum((lanes[2 * pol + 1] < 0) != (expected.imag < 0)))
        bench.log(f"record beats {positions[0]} to {positions[-1]} of the superframe, step in beat {step_beat}, "
                  f"{errors} bit errors in the {len(before)} beats ahead of it")
        assert errors == 0, f"{errors} bit errors in the record ahead of the step"


@pyuvm.test()
class CaptureLol(MonTest):
    """A wrong X seed makes the training check fail; the rise of LOL triggers a symbol record."""

    SEED = SEED_CAPTURE_LOL
    PRE = 200
    CLOCKS = 14 * 2048 * 3

    async def scenario(self):
        bench = self.bench
        await bench.acquire(frames=4)
        arm_clock = await self.arm(SOURCE_SYMBOL | EN_LOL | (self.PRE << 16))
        self.detach_decoder()
        await bench.apb.write_ok(regs.REG_SYNC_SEED_X, framing.SEED_X ^ 0x5555)
        bench.log("X training seed changed, the training check fails from the next superframe")
        status = await self.wait_done(6 * 2048)
        rise = self.log.first_after("mo_lol", arm_clock)
        assert rise is not None and status["cause"] == CAUSE_LOL, status
        self.check_symbols(await self.read_record(), self.log.cp_beats[rise], status["k"])
        self.check_probe()


def pilot_errors(symbols, beat_index, p, fmt):
    """Exact pilot error powers and training bit errors per whole superframe of the cpr output stream.

    symbols are integer components (2 pols x N, complex) as they leave cpr.
    Returns a list of (first beat, pilot error sum X and Y, training errors X and Y).
    """
    level = 972 if fmt == framing.QAM16 else 724
    ref = np.stack([framing.reference_symbols(seed, framing.QPSK) for seed in (framing.SEED_X, framing.SEED_Y)])
    ref = np.sign(ref.real) * level + 1j * np.sign(ref.imag) * level
    starts = np.flatnonzero(beat_index == 0)
    out = []
    beats = framing.SF_LEN // p
    for start in starts:
        if start + beats > beat_index.size or not np.array_equal(beat_index[start:start + beats], np.arange(beats)):
            continue
        frame = symbols[:, start * p:(start + beats) * p]
        refs = frame[:, framing.REF_POS]
        error = refs - ref
        power = np.rint(error.real) ** 2 + np.rint(error.imag) ** 2
        pilots = power[:, framing.TRN_LEN:].sum(axis=1)
        trn = refs[:, :framing.TRN_LEN]
        expected = ref[:, :framing.TRN_LEN]
        wrong = ((trn.real < 0) != (expected.real < 0)).astype(int) + ((trn.imag < 0) != (expected.imag < 0)).astype(int)
        if fmt == framing.QAM16:
            wrong += (np.abs(trn.real) < 648).astype(int) + (np.abs(trn.imag) < 648).astype(int)
        out.append((int(start), pilots.astype(np.int64), wrong.sum(axis=1)))
    return out


class Measured(MonTest):
    """Lock, set the windows and wait for published measurements."""

    FORMAT = framing.QPSK
    CLOCKS = 16 * 2048 * 3
    MEAS = 0x0000_0000

    async def lock_and_measure(self, windows, shift):
        """Wait for windows published after lock of the SNR (shift 0) or BER (shift 16) count."""
        bench = self.bench
        await bench.apb.write_ok(REG["MEAS"], self.MEAS)
        await bench.acquire(frames=4)
        self.after_lock()
        start = await bench.apb.read_ok(REG["MEAS_STATUS"])
        while True:
            await bench.run_frames(0.5)
            status = await bench.apb.read_ok(REG["MEAS_STATUS"])
            done = ((status >> shift) - (start >> shift)) & 0xFF
            if done >= windows + 1:
                break
        values = {name: await bench.apb.read_ok(REG[name]) for name in
                  ("SNR_X", "SNR_Y", "EVM", "MSE_X", "MSE_Y", "MEAS_STATUS", "BER_X", "BER_Y", "BER_BITS")}
        bench.log("measurements: " + ", ".join(f"{k} 0x{v:08x}" for k, v in values.items()))
        # the window open at lock can hold the alignment rebase, so one drop is allowed
        drops = [((values["MEAS_STATUS"] >> k) - (start >> k)) & 0xFF for k in (8, 24)]
        assert max(drops) <= 1, f"windows dropped after lock: SNR {drops[0]}, BER {drops[1]}"
        return values

    def after_lock(self):
        pass

    def stream_frames(self):
        symbols, beat_index = self.bench.symbols.symbols()
        return pilot_errors(symbols * regs.SYM_ONE, beat_index, self.bench.p, self.FORMAT)


@pyuvm.test()
class PilotSnrEvm(Measured):
    """Pilot SNR and EVM at 16 dB: exact against the cpr output, within a bound of the float model and channel."""

    CHANNEL = channel.ChannelConfig(snr_db=16.0, **METRO)
    SEED = SEED_PILOT_SNR
    MEAS = 0x0000_0401
    # 0.4 dB of the accuracy target plus three standard deviations of two estimates
    # from 510 pilots each (0.19 dB apiece)
    FLOAT_BOUND_DB = 1.0
    CHANNEL_BOUND_DB = 1.2 + 0.6

    async def scenario(self):
        bench = self.bench
        values = await self.lock_and_measure(windows=1, shift=0)
        frames = self.stream_frames()
        sums = {}
        for k in range(len(frames) - 1):
            if frames[k + 1][0] - frames[k][0] == framing.SF_LEN // bench.p:
                sums[frames[k][0]] = frames[k][1] + frames[k + 1][1]
        means = {start: [int(total) * 257 >> 17 for total in pair] for start, pair in sums.items()}
        matches = [start for start, mean in means.items() if mean == [values["MSE_X"], values["MSE_Y"]]]
        bench.log(f"MSE X/Y {values['MSE_X']}/{values['MSE_Y']}; two-superframe means of the cpr output: "
                  + ", ".join(f"{m[0]}/{m[1]}" for m in means.values()))
        assert matches, "the published MSE matches no window of two superframes at the cpr output"

        # SNR and EVM follow from M by the specified arithmetic
        for pol, name in enumerate("XY"):
            mean = values[f"MSE_{name}"]
            assert values[f"SNR_{name}"] == min((1 << 28) // mean, (1 << 24) - 1)
            evm = (values["EVM"] >> (16 * pol)) & 0xFFFF
            assert evm * evm <= mean * 4096 < (evm + 1) * (evm + 1)
        dut_db = np.array([10 * np.log10(values[f"SNR_{n}"] / 256) for n in "XY"])
        evm_pct = np.array([100 * ((values["EVM"] >> (16 * pol)) & 0xFFFF) / 65536 for pol in range(2)])

        # the float receiver on the same channel and seed, measured on its pilots
        ref_db, ref_evm = float_pilot_metrics(bench, frames=4)
        bench.log(f"pilot SNR X/Y: DUT {dut_db[0]:.2f}/{dut_db[1]:.2f} dB, float model {ref_db[0]:.2f}/{ref_db[1]:.2f} dB, "
                  f"channel {bench.cfg.snr_db} dB; EVM DUT {evm_pct[0]:.2f}/{evm_pct[1]:.2f} %, "
                  f"float {ref_evm[0]:.2f}/{ref_evm[1]:.2f} %")
        assert np.all(np.abs(dut_db - ref_db) <= self.FLOAT_BOUND_DB), "pilot SNR off the float model"
        assert np.all(dut_db >= bench.cfg.snr_db - self.CHANNEL_BOUND_DB), "pilot SNR too far below the channel"
        assert np.all(dut_db <= bench.cfg.snr_db + 0.6), "pilot SNR above the channel SNR"

        # the frequency readout and its coarse and fine parts against the channel offset
        freq = await bench.apb.read_ok(regs.load()["ZM_REG_MON_FREQ"])
        coarse = await bench.apb.read_ok(REG["FREQ_COARSE"])
        fine = await bench.apb.read_ok(REG["FREQ_FINE"])
        rs = [signed24(word) / (1 << 24) for word in (freq, coarse, fine)]
        bench.log(f"frequency: F {rs[0]:+.5f} Rs = coarse {rs[1]:+.5f} + fine {rs[2]:+.5f}, "
                  f"channel {bench.cfg.freq_offset:+.5f} Rs")
        assert abs(rs[0] - bench.cfg.freq_offset) < 0.002, "frequency readout off the channel offset"
        assert abs(rs[1] + rs[2] - rs[0]) < 0.001, "coarse and fine parts do not add up to F"
        self.check_probe()


def signed24(word):
    word &= 0xFF_FFFF
    return word - (1 << 24) if word >> 23 else word


def float_pilot_metrics(bench, frames):
    """Pilot SNR (dB) and RMS EVM (%) per polarization of the float receiver."""
    cfg = bench.cfg
    rx_cfg = float_rx.RxConfig(
        p=bench.p, ntaps=bench.ntaps, nphases=bench.nphases, fmt=bench.fmt, cd_ps_nm=cfg.cd_ps_nm,
        cd_band=coeffs.signal_band(cfg), taps=coeffs.mmse_taps(cfg, bench.ntaps, cfg.snr_db, p=bench.p),
    )
    link = channel.Link(dataclasses.replace(cfg), bench.seed, bench.fmt, SynthModel(0))
    result = float_rx.measure(link, rx_cfg, beats=frames * bench.beats_per_frame, skip_frames=frames - 2)
    pilots = result.kind == 1
    error = result.symbols[:, pilots] - result.sent[:, pilots]
    power = np.mean(np.abs(error) ** 2, axis=1)
    return 10 * np.log10(1.0 / power), 100 * np.sqrt(power)


@pyuvm.test()
class TrainingBer(Measured):
    """Training BER at 8 dB in QPSK: exact against the cpr output and within the Poisson bound of the decoder's count."""

    CHANNEL = channel.ChannelConfig(snr_db=10.0, **QUIET)
    SEED = SEED_TRAINING_BER
    MEAS = 0x0000_0302
    CLOCKS = 24 * 2048 * 3
    # Raise the EVM limit to 50 % (6 dB). The reset limit stands for about
    # 14.5 dB, so at 10 dB the sequencer would wait in DD for mo_lol to fall.
    LOL = 0x0006_8003
    # acquire at 10 dB, then measure at 8 dB, where a window counts about 20 errors
    MEASURE_SNR_DB = 8.0

    def after_lock(self):
        """Lower the channel SNR from the next ADC beat on."""
        bench = self.bench
        bench.adc.flush()
        adc = bench.link.adc
        adc.noise_std = np.sqrt(10.0 ** (-self.MEASURE_SNR_DB / 10.0))
        self.change_frame = int((adc.time - bench.link.optical.delay) / 2) // framing.SF_LEN
        bench.log(f"channel SNR {self.MEASURE_SNR_DB} dB from sent superframe {self.change_frame}")

    async def scenario(self):
        bench = self.bench
        await bench.apb.write_ok(NAMES["ZM_REG_MON_LOL"], self.LOL)
        values = await self.lock_and_measure(windows=1, shift=16)
        windows = 1 << 3
        frames = self.stream_frames()
        found = None
        for k in range(len(frames) - windows + 1):
            group = frames[k:k + windows]
            if group[-1][0] - group[0][0] != (windows - 1) * (framing.SF_LEN // bench.p):
                continue
            errors = sum(f[2] for f in group)
            if list(errors) == [values["BER_X"], values["BER_Y"]]:
                found = k
        assert values["BER_BITS"] == 2 * framing.TRN_LEN * windows, f"BER_BITS {values['BER_BITS']}"
        assert found is not None, "the published training errors match no window at the cpr output"

        # against the data BER that the decoder model counts over the locked superframes
        ber = bench.check_decoder(min_frames=windows - 1)
        counted = []
        for index, frame in enumerate(bench.decoder.frames):
            if frame["beats"] == bench.beats_per_frame:
                sent, frame_ber = bench.decoder.compare(bench.link.optical.frames, index)
                if sent > self.change_frame:
                    counted.append(frame_ber)
        assert counted, "no whole superframe left after the SNR change"
        data_ber = float(np.mean(counted))
        estimate = (values["BER_X"] + values["BER_Y"]) / (2 * values["BER_BITS"])
        expected = data_ber * 2 * values["BER_BITS"]
        low, high = poisson_interval(expected)
        bench.log(f"training BER estimate {estimate:.2e} ({values['BER_X'] + values['BER_Y']} errors in "
                  f"{2 * values['BER_BITS']} bits), data BER counted by the decoder over {len(counted)} "
                  f"superframes {data_ber:.2e}, white noise {float(channel.awgn_ber(framing.QPSK, self.MEASURE_SNR_DB)):.2e} "
                  f"(worst superframe {ber:.2e}); 99.9 % interval of the count {low} to {high}")
        assert low <= values["BER_X"] + values["BER_Y"] <= high, "training BER estimate off the counted BER"
        self.check_probe()


def poisson_interval(mean, tail=5e-4):
    """Smallest and largest counts outside the tail probability at each side of a Poisson mean."""
    from scipy import stats

    return int(stats.poisson.ppf(tail, mean)), int(stats.poisson.isf(tail, mean))
