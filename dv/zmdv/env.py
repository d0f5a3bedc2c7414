"""Top-level pyuvm environment: ADC, synthesizer, decoder and APB agents."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from pyuvm import uvm_agent, uvm_env, uvm_monitor

from . import channel, framing, regs

LLR_W = 6


class GapPlan:
    """Clocks with adc_valid low, by beat index: a random rate and forced windows."""

    def __init__(self, rate=0.0, seed=0):
        self.rate = rate
        self.rng = np.random.default_rng(seed)
        self.windows = {}

    def add(self, before_beat, clocks):
        """Hold adc_valid low for clocks clocks before beat before_beat."""
        self.windows[before_beat] = self.windows.get(before_beat, 0) + clocks

    def gap_before(self, beat):
        extra = self.windows.pop(beat, 0)
        if self.rate:
            while self.rng.random() < self.rate:
                extra += 1
        return extra


class AdcDriver:
    """Drives adc_* from a Link once per clock and answers synth_freq through the synthesizer model.

    The decoder model and any other monitors sample in the same coroutine,
    which keeps the testbench near the simulator's speed.
    """

    def __init__(self, dut, link, p, gaps=None, decoder=None, chunk=None):
        self.dut = dut
        self.link = link
        self.p = p
        self.gaps = gaps or GapPlan()
        self.decoder = decoder
        self.synth = link.adc.synth
        # Beats are generated a few at a time for speed. A synthesizer change
        # therefore reaches the samples up to chunk beats after its delay.
        delay = self.synth.delay if self.synth is not None else 8
        self.chunk = chunk or max(1, min(8, delay // 2))
        self.queue = []
        self.beats = 0
        self.clocks = 0
        self.pending_gap = 0
        self.enabled = True
        self.record = []
        self.keep_record = False
        self.hold_low = False
        self.monitors = []
        self._task = None
        self._zero()

    def _zero(self):
        dut = self.dut
        dut.adc_valid.value = 0
        for lane in channel.LANES:
            getattr(dut, f"adc_{lane}").value = 0

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def flush(self):
        """Drop generated beats so that a change of the link applies from the next beat."""
        if self.queue:
            self.link.adc.time -= len(self.queue) * 2 * self.p * self.link.adc.step()
            self.queue = []

    def _next_beat(self):
        if not self.queue:
            block = self.link.beats(self.p, self.chunk)
            self.queue = [[channel.pack_lane(lane) for lane in beat] + [beat] for beat in block]
        return self.queue.pop(0)

    async def _run(self):
        dut = self.dut
        handles = [getattr(dut, f"adc_{lane}") for lane in channel.LANES]
        valid = dut.adc_valid
        rst_n = dut.rst_n
        synth_valid = dut.synth_valid
        synth_freq = dut.synth_freq
        edge = RisingEdge(dut.clk)
        read_only = ReadOnly()
        while True:
            await edge
            self.clocks += 1

            # drive the next beat or a gap
            drive = self.enabled and not self.hold_low and int(rst_n.value)
            if drive and self.pending_gap == 0:
                self.pending_gap = -1 - self.gaps.gap_before(self.beats)
            if drive and self.pending_gap < -1:
                self.pending_gap += 1
                drive = False
            if drive:
                self.pending_gap = 0
                words = self._next_beat()
                for handle, word in zip(handles, words):
                    handle.value = word
                valid.value = 1
                self.beats += 1
                if self.keep_record:
                    self.record.append(words[4])
            else:
                valid.value = 0

            # sample the synthesizer word and the LLR port
            await read_only
            if int(synth_valid.value):
                self.synth.clock(1, int(synth_freq.value))
            else:
                self.synth.clock(0, 0)
            if self.decoder is not None:
                self.decoder.sample()
            for monitor in self.monitors:
                monitor.sample()


class DecoderModel:
    """FEC decoder stand-in: takes every LLR beat and checks the framing signals.

    The marker and format are checked on every beat. The LLR fields are kept
    as raw words and checked a superframe at a time, which keeps the per-clock
    cost low.
    """

    def __init__(self, dut, p, link=None):
        self.dut = dut
        self.p = p
        self.link = link
        self.beats_per_frame = framing.SF_LEN // p
        self.frames = []
        self.current = None
        self.errors = []
        self.clock = 0
        self.valid_high = 0
        self.first_valid_clock = None
        self.handles = (dut.llr_valid, dut.llr_sof, dut.llr_format, dut.llr_data)
        self.llr_count = 2 * p * 4

    def sample(self):
        valid, sof, fmt, data = self.handles
        self.clock += 1
        if not int(valid.value):
            return
        if self.first_valid_clock is None:
            self.first_valid_clock = self.clock
        self.valid_high += 1
        sof = int(sof.value)
        fmt = int(fmt.value)

        # check the superframe marker and the format
        if sof:
            if self.current is not None and self.current["beats"] != self.beats_per_frame:
                self.fail(f"llr_sof after {self.current['beats']} beats, expected {self.beats_per_frame}")
            self.current = {"format": fmt, "beats": 0, "words": [], "start_clock": self.clock}
            self.frames.append(self.current)
        elif self.current is not None:
            if self.current["beats"] == self.beats_per_frame:
                self.fail(f"no llr_sof after {self.beats_per_frame} beats")
            if fmt != self.current["format"]:
                self.fail(f"llr_format changed inside a superframe at beat {self.current['beats']}")
        if self.current is None:
            return
        self.current["beats"] += 1
        self.current["words"].append(int(data.value))

    def reset(self):
        """Forget the superframe in progress, as the decoder does on a link reset."""
        self.current = None

    def fail(self, message):
        self.errors.append((self.clock, message))

    def frame_llrs(self, index):
        """LLRs of a received superframe, shape (2, symbols, 4), after the field checks."""
        frame = self.frames[index]
        if "llrs" not in frame:
            words = frame["words"]
            llrs = channel.unpack_many(words, self.llr_count, LLR_W)
            llrs = llrs.reshape(len(words), 2, self.p, 4).transpose(1, 0, 2, 3).reshape(2, -1, 4)
            if np.any(np.abs(llrs) > framing.LLR_MAX):
                self.fail(f"superframe {index}: LLR of -32 on the output")
            if frame["format"] == framing.QPSK and np.any(llrs[:, :, 2:]):
                self.fail(f"superframe {index}: QPSK beat with LLRs 2 and 3 not zero")
            frame["llrs"] = llrs
        return frame["llrs"]

    def check_all(self):
        for index in range(len(self.frames)):
            self.frame_llrs(index)
        return self.errors

    def compare(self, tx_frames, index):
        """Sent superframe that output superframe index matches, and its bit error ratio."""
        llrs = self.frame_llrs(index)
        fmt = self.frames[index]["format"]
        nbits = framing.bits_per_symbol(fmt)
        hard = (llrs[:, framing.DATA_POS, :nbits] < 0).astype(np.uint8)
        best = None
        for frame in tx_frames:
            if frame.fmt != fmt:
                continue
            errors = int(np.sum(hard[:, :256] != frame.bits[:, framing.DATA_POS[:256], :nbits]))
            if best is None or errors < best[0]:
                best = (errors, frame)
        if best is None:
            return None, None
        frame = best[1]
        errors = int(np.sum(hard != frame.bits[:, framing.DATA_POS, :nbits]))
        return frame.index, errors / hard.size


class SymbolMonitor:
    """Collects cpr output symbols and tags to measure the output SNR."""

    def __init__(self, dut, p, prefix="cp"):
        self.p = p
        self.valid = getattr(dut, f"{prefix}_valid")
        self.buses = [getattr(dut, f"{prefix}_{b}") for b in ("xi", "xq", "yi", "yq")]
        self.tag = getattr(dut, f"{prefix}_tag")
        self.beats = []

    def sample(self):
        if int(self.valid.value):
            self.beats.append(([int(b.value) for b in self.buses], int(self.tag.value)))

    def symbols(self):
        """Complex symbols (2 x beats*P) at unit amplitude and the beat index of each beat."""
        lanes = [channel.unpack_many([beat[0][k] for beat in self.beats], self.p, 12).reshape(-1)
                 for k in range(4)]
        out = np.stack([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]])
        index = np.array([(tag >> regs.TAG_BEAT) & ((1 << regs.BEAT_W) - 1) for _, tag in self.beats])
        return out / regs.SYM_ONE, index


async def clock_and_reset(dut, period_ns=2.5, reset_clocks=8):
    """Start the clock and apply a reset."""
    from cocotb.clock import Clock

    # Give rst_n a falling edge before the first clock, so the asynchronous
    # reset clears the random initial state as it does at power-on.
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, period_ns, unit="ns").start())
    for _ in range(reset_clocks):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


class AdcAgent(uvm_agent):
    """ADC lanes and the synthesizer answer, driven from the bench's link."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")

    def start_of_simulation_phase(self):
        self.logger.info(f"ADC driver: P={self.bench.p}, random gap rate {self.bench.gaps.rate}")


class ApbAgent(uvm_agent):
    """Register port; the driver exists once the bench has left reset."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")


class DecoderMonitor(uvm_monitor):
    """Reports the decoder model's findings at the end of the test."""

    def build_phase(self):
        self.bench = self.cdb_get("BENCH")

    def check_phase(self):
        model = self.bench.decoder
        model.check_all()
        for clock, message in model.errors[:10]:
            self.logger.error(f"decoder: clock {clock}: {message}")
        assert not model.errors, f"decoder model found {len(model.errors)} errors"
        self.logger.info(f"decoder: {model.valid_high} LLR beats, {len(model.frames)} superframes, no framing error")


class TopEnv(uvm_env):
    """ADC, APB and decoder agents around zm_top."""

    def build_phase(self):
        self.adc = AdcAgent("adc", self)
        self.apb = ApbAgent("apb", self)
        self.decoder = DecoderMonitor("decoder", self)
