"""Top-level bench shared by the zm_top tests."""

import dataclasses
import gc
import os
import pickle
import time

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout
from pyuvm import ConfigDB, uvm_test

from zmdv import boundary, channel, coeffs, env, float_rx, framing, recorder, regs
from zmdv.apb import ApbDriver
from zmdv.sim import params_from_env
from zmdv.synth import SynthModel

CLOCK_NS = 2.5
# The timing loop allows a new word up to four of its blocks (256 / P beats
# each) to reach the samples. The model answers after two blocks.
SYNTH_BLOCKS = 2
METRO = dict(
    cd_ps_nm=500.0,
    freq_offset=0.05,
    dgd=0.25,
    jones_theta=0.5,
    jones_phi=0.3,
    linewidth_ts=2e-5,
    iq_gain_db=(0.3, -0.2),
    iq_phase_deg=(2.0, -1.5),
    dc=(2.0, -1.0, 1.0, -2.0),
)
UNITS = ("cdeq", "mimo", "sync", "foe", "cpr", "demap", "ingress", "tr", "adapt", "mon")

# Boundaries a case replays (PROBE_UNITS) where another run of its build
# replays every unit. The acquisition set follows the frame search, the
# frequency and phase loops and the LLRs, and the format set holds the units
# that take the committed format.
ACQUISITION_UNITS = ("sync", "foe", "cpr", "demap")
FORMAT_UNITS = ("adapt", "cpr", "demap", "mon")


def build_params():
    params = {"P": 8, "NTAPS": 15, "NPHASES": 32}
    params.update(params_from_env())
    return params


class Bench:
    """Channel, agents, probes and the host sequences of one top-level run."""

    def __init__(self, dut, cfg, seed, fmt=framing.QPSK, gaps=None, probe_units=UNITS, name="run"):
        params = build_params()
        dut = env.bench_top(dut)
        self.dut = dut
        self.name = name
        self.p = params["P"]
        self.ntaps = params["NTAPS"]
        self.nphases = params["NPHASES"]
        self.cfg = dataclasses.replace(cfg)
        self.seed = seed
        self.fmt = fmt
        self.synth = SynthModel(SYNTH_BLOCKS * 256 // self.p)
        self.link = channel.Link(self.cfg, seed, fmt, self.synth)
        self.gaps = gaps or env.GapPlan()
        self.beats_per_frame = framing.SF_LEN // self.p
        self.decoder = env.DecoderModel(dut, self.p, self.link)
        self.adc = env.AdcDriver(dut, self.link, self.p, self.gaps, self.decoder, period_ns=CLOCK_NS)
        self.apb = None
        self.probe = None
        self.probe_units = [u for u in probe_units if u in boundary.MODELS]
        self.symbols = env.SymbolMonitor(dut, self.p) if hasattr(dut, "cp_valid") else None

    def log(self, message):
        cocotb.log.info(f"[{self.name}] {message}")

    async def start(self, probe=True, adc=True):
        """Clock, reset, agents and probes, and the ADC beats unless adc is False."""
        self.log(f"P={self.p} NTAPS={self.ntaps} NPHASES={self.nphases} seed={self.seed} channel {self.cfg}")
        self.apb = ApbDriver(self.dut)
        await env.clock_and_reset(self.dut, CLOCK_NS)
        if probe and self.probe_units:
            self.probe = boundary.Probe(self.dut, self.probe_units, self.p, self.ntaps, self.nphases).start()
            if self.probe.missing:
                self.log(f"probe: signals not in zm_top: {', '.join(self.probe.missing)}")
        if self.symbols is not None:
            self.adc.symbols = self.symbols
        else:
            self.log("cp_valid not visible: output SNR cannot be measured")
        # Keep the objects of the set-up (modules, models, channel tables)
        # out of every later garbage collection, which would otherwise walk
        # them again and again during a long run.
        gc.collect()
        gc.freeze()
        if adc:
            self.adc.start()

    async def clocks(self, count):
        """Return on the count-th rising edge from now, as ClockCycles does.

        The wait runs on a timer to the middle of the clock before that edge,
        so no Python code runs on the clocks in between.
        """
        clk = self.dut.clk
        if count <= 2:
            await ClockCycles(clk, count)
            return
        period = int(CLOCK_NS * 1000)
        await RisingEdge(clk)
        await Timer(period * (count - 2) + period // 2, unit="ps")
        await RisingEdge(clk)

    # host sequences

    async def check_id(self):
        value = await self.apb.read_ok(regs.REG_ID)
        assert value == regs.ID_VALUE, f"ID reads 0x{value:08x}, expected 0x{regs.ID_VALUE:08x}"

    async def load_cd_bank(self, bank):
        """Write the CD coefficients of the channel into a bank; return the gain they leave."""
        words, gain = coeffs.cd_bank(self.cfg, self.p)
        base = regs.WIN_CD_BASE + 4 * bank * regs.CD_BANK_WORDS
        for index, word in enumerate(words):
            await self.apb.write_ok(base + 4 * index, word)
        self.log(f"CD bank {bank}: {len(words)} coefficients for {self.cfg.cd_ps_nm} ps/nm written")
        return gain

    async def load_taps(self, cd_gain, parity=0, tap_cfg=None):
        """Write the fixed taps for the channel (or for tap_cfg) and push them to mimo."""
        words, _ = coeffs.tap_set(tap_cfg or self.cfg, self.p, self.ntaps, self.cfg.snr_db, parity, regs.AGC_TARGET_RMS, cd_gain)
        for index, word in sorted(words.items()):
            await self.apb.write_ok(regs.WIN_TAP_BASE + 4 * index, word)
        await self.apb.write_ok(regs.WIN_TAP_BASE + 4 * regs.TAP_PUSH_INDEX, regs.TAP_PUSH_TAPS)
        self.log(f"fixed taps written and pushed ({len(words)} words)")

    async def frame_index(self):
        return (await self.apb.read_ok(regs.REG_FRAME)) & 0xFFFF

    async def commit(self, fields, ahead=1, wait=True, limit_frames=4, target=None):
        """Write shadow fields, commit them ahead superframes from now (or at target) and wait until done."""
        for addr, value in fields.items():
            await self.apb.write_ok(addr, value)
        if target is None:
            target = (await self.frame_index() + ahead) & 0xFFFF
        result = await self.apb.write(regs.REG_COMMIT, target)
        assert not result.slverr, "commit refused"
        self.log(f"commit armed for superframe {target}: " + ", ".join(f"0x{a:04x}={v}" for a, v in fields.items()))
        if not wait:
            return target
        for _ in range(limit_frames * 4 + 8):
            status = await self.apb.read_ok(regs.REG_COMMIT_STATUS)
            if status & regs.COMMIT_DONE:
                self.log(f"commit done, status 0x{status:08x}")
                return status >> 16
            await self.clocks(self.beats_per_frame // 4)
        raise AssertionError(f"commit for superframe {target} not done within {limit_frames} superframes")

    async def enable(self, adapt=False):
        value = regs.CTRL_SEQ_EN | (regs.CTRL_ADAPT_EN if adapt else 0)
        await self.apb.write_ok(regs.REG_CTRL, value)
        self.log(f"sequencer enabled, adaptation {'on' if adapt else 'off'}")

    async def status(self):
        value = await self.apb.read_ok(regs.REG_STATUS)
        return value, value & ((1 << regs.SEQ_W) - 1)

    async def wait_lock(self, frames=4):
        """Wait for LOCKED; fail after frames superframes of ADC beats."""
        start = self.adc.beats
        limit = start + frames * self.beats_per_frame
        last_state = None
        while self.adc.beats < limit:
            await self.clocks(256)
            value, state = await self.status()
            if state != last_state:
                self.log(f"beat {self.adc.beats - start}: sequencer state {state}, status 0x{value:08x}")
                last_state = state
            if value & regs.STATUS_LOCKED:
                self.log(f"locked after {(self.adc.beats - start) / self.beats_per_frame:.2f} superframes")
                return self.adc.beats - start
        cause = await self.apb.read_ok(regs.REG_CAUSE)
        raise AssertionError(f"no lock within {frames} superframes, state {last_state}, cause 0x{cause:08x}")

    async def run_frames(self, frames):
        target = self.adc.beats + int(frames * self.beats_per_frame)
        while self.adc.beats < target:
            await self.clocks(512)
            self.log(f"beat {self.adc.beats}, {len(self.decoder.frames)} output superframes")

    async def park(self):
        """Hold the sequencer in IDLE and give the taps to the host."""
        await self.apb.write_ok(regs.REG_CTRL, 0)

    async def acquire(self, frames=4, bank=None, tap_cfg=None):
        """Reset to lock with the CD bank and fixed taps loaded over APB.

        Bank 0 is active after reset and cannot be written, so the set goes
        into the other bank and a commit (applied unlocked) selects it.
        """
        await self.check_id()
        await self.park()
        active = (await self.apb.read_ok(regs.REG_SH_CD_BANK + regs.ACTIVE_OFFSET)) & 1
        bank = 1 - active if bank is None else bank
        gain = await self.load_cd_bank(bank)
        await self.commit({regs.REG_SH_CD_BANK: bank, regs.REG_SH_FORMAT: self.fmt}, ahead=2)
        status = await self.apb.read_ok(regs.REG_COMMIT_STATUS)
        assert not status & regs.COMMIT_OFFBOUND, f"start-up commit applied off its boundary, status 0x{status:08x}"
        await self.load_taps(gain, tap_cfg=tap_cfg)
        await self.enable(adapt=False)
        return await self.wait_lock(frames)

    # checks

    def stop(self):
        self.adc.stop()
        if self.probe is not None:
            self.probe.stop()
        if self.adc.stream is not None and os.environ.get("ZM_KEEP_RECORDS") != "1":
            # The readers keep their files open, so removing them only saves
            # the disk space of a long run once the simulator exits.
            for name in (recorder.PROBE_FILE, recorder.BENCH_FILE):
                if os.path.exists(name):
                    os.remove(name)
        if self.probe is not None:
            dump = os.environ.get("ZM_PROBE_DUMP")
            if dump:
                # keep the records, so the models can be replayed without a simulation
                if os.path.isdir(dump):
                    dump = os.path.join(dump, f"{self.name}.pkl")
                with open(dump, "wb") as handle:
                    pickle.dump(self.probe.records, handle)
                self.log(f"probe records written to {dump}")

    def check_decoder(self, min_frames=1, max_ber=None):
        """Decoder model errors, then bit errors of every whole output superframe."""
        self.decoder.check_all()
        for clock, message in self.decoder.errors[:10]:
            self.log(f"decoder: clock {clock}: {message}")
        assert not self.decoder.errors, f"decoder model: {len(self.decoder.errors)} framing errors"
        whole = [k for k, f in enumerate(self.decoder.frames) if f["beats"] == self.beats_per_frame]
        assert len(whole) >= min_frames, f"{len(whole)} whole output superframes, expected {min_frames}"
        worst = 0.0
        for k in whole:
            sent, ber = self.decoder.compare(self.link.optical.frames, k)
            fmt = self.decoder.frames[k]["format"]
            self.log(f"output superframe {k}: format {fmt}, matches sent superframe {sent}, BER {ber:.2e}")
            assert sent is not None, f"output superframe {k} matches no sent superframe of format {fmt}"
            if ber:
                self.log_error_blocks(k, sent)
            worst = max(worst, ber)
        if max_ber is not None:
            assert worst <= max_ber, f"BER {worst:.2e} above {max_ber:.2e}"
        return worst

    def log_error_blocks(self, index, sent):
        """Print the 64-symbol blocks of an output superframe that hold bit errors."""
        fmt = self.decoder.frames[index]["format"]
        nbits = framing.bits_per_symbol(fmt)
        hard = (self.decoder.frame_llrs(index)[:, :, :nbits] < 0).astype(np.uint8)
        wrong = np.any(hard != self.link.optical.frames[sent].bits[:, :, :nbits], axis=2)
        wrong[:, framing.REF_POS] = False
        blocks = wrong[:, framing.TRN_LEN:].reshape(2, -1, framing.BLK_LEN).sum(axis=2)
        for pol in range(2):
            bad = np.flatnonzero(blocks[pol])
            self.log(f"  pol {'XY'[pol]}: {int(blocks[pol].sum())} wrong symbols in blocks "
                     + ", ".join(f"{b}:{blocks[pol, b]}" for b in bad[:16]))

    def check_boundaries(self):
        """Bit-exact comparison of every replayed unit against its model."""
        if self.probe is None or not self.probe.records:
            raise AssertionError("no probe records")
        skipped = [u for u in UNITS if u not in self.probe_units]
        if skipped:
            self.log(f"boundaries not replayed in this case: {', '.join(skipped)}")
        failures = []
        for unit in self.probe_units:
            started = (time.perf_counter(), time.process_time())
            try:
                mismatch, summary = boundary.check(unit, self.probe.records, self.p, self.ntaps, self.nphases)
            except KeyError as error:
                self.log(f"boundary {unit}: cannot be checked: {error}")
                failures.append((1 << 62, f"{unit}: {error}"))
                continue
            counts = ", ".join(f"{stream} {count}" for stream, count in summary.items())
            self.log(f"boundary {unit}: replayed {len(self.probe.records)} clocks in "
                     f"{time.perf_counter() - started[0]:.1f} s, {time.process_time() - started[1]:.1f} s CPU")
            if mismatch is not None:
                self.log(f"boundary {unit}: {mismatch}")
                failures.append((mismatch.clock if mismatch.clock >= 0 else 1 << 61, str(mismatch)))
            elif not any(summary.values()):
                self.log(f"boundary {unit}: no event compared")
                failures.append((1 << 62, f"{unit}: no event compared"))
            else:
                self.log(f"boundary {unit}: matches the model ({counts})")
        if failures:
            clock, first = min(failures)
            raise AssertionError(f"{len(failures)} units fail the boundary check, first: {first}")

    def output_snr(self):
        """SNR of the cpr output on data symbols against what was sent, per polarization."""
        if self.symbols is None or not self.symbols.beats:
            return None
        symbols, beat_index = self.symbols.symbols()
        if symbols.shape[1] < framing.SF_LEN:
            return None
        starts = np.flatnonzero(beat_index == 0)
        whole = [s for s in starts if s + self.beats_per_frame <= beat_index.size]
        if not whole:
            return None
        start = whole[-1] * self.p
        rx = symbols[:, start: start + framing.SF_LEN]
        best = None
        for frame in self.link.optical.frames:
            sent = frame.symbols
            score = abs(np.vdot(sent[0, framing.DATA_POS[:512]], rx[0, framing.DATA_POS[:512]]))
            if best is None or score > best[0]:
                best = (score, sent)
        sent = best[1][:, framing.DATA_POS]
        got = rx[:, framing.DATA_POS]
        error = np.mean(np.abs(got - sent) ** 2, axis=1)
        return 10 * np.log10(np.mean(np.abs(sent) ** 2, axis=1) / error)

    def counter_offset(self):
        """Receiver superframe index minus sent index, from the last whole superframe at the cpr output."""
        symbols, beat_index = self.symbols.symbols()
        tags = [tag for _, tag in self.symbols.beats]
        starts = np.flatnonzero(beat_index == 0)
        assert starts.size, "no superframe start at the cpr output"
        start = starts[-1]
        if start + self.beats_per_frame > beat_index.size:
            assert starts.size > 1, "no whole superframe at the cpr output"
            start = starts[-2]
        rx = symbols[:, start * self.p: start * self.p + framing.SF_LEN]
        scores = [abs(np.vdot(f.symbols[0, framing.DATA_POS[:512]], rx[0, framing.DATA_POS[:512]]))
                  for f in self.link.optical.frames]
        sent = int(np.argmax(scores))
        dut = (tags[start] >> regs.TAG_SF) & ((1 << regs.SF_W) - 1)
        return (dut - sent) & 0xFFFF

    def float_reference(self, frames=3, cfg=None):
        """Output SNR of the float receiver with taps computed from the channel, same seed."""
        cfg = cfg or self.cfg
        rx_cfg = float_rx.RxConfig(
            p=self.p, ntaps=self.ntaps, nphases=self.nphases, fmt=self.fmt, cd_ps_nm=cfg.cd_ps_nm,
            cd_band=coeffs.signal_band(cfg), taps=coeffs.mmse_taps(cfg, self.ntaps, cfg.snr_db, p=self.p),
        )
        link = channel.Link(cfg, self.seed, self.fmt, SynthModel(0))
        result = float_rx.measure(link, rx_cfg, beats=frames * self.beats_per_frame, skip_frames=frames - 2)
        return result.snr_db

    def report_snr(self):
        dut_snr = self.output_snr()
        ref_snr = self.float_reference(4)
        self.log(f"output SNR X/Y: DUT {_db(dut_snr)}, float model {_db(ref_snr)}, channel {self.cfg.snr_db} dB")
        return dut_snr, ref_snr


def _db(values):
    if values is None:
        return "n/a"
    return "/".join(f"{v:.2f}" for v in values) + " dB"


async def timed(dut, coroutine, clocks):
    """Run a test body under a clock watchdog."""
    return await with_timeout(coroutine, clocks * CLOCK_NS, "ns")



class TopTest(uvm_test):
    """Base of the zm_top tests: one bench, the environment and a clock watchdog.

    A test sets CHANNEL, SEED, FORMAT and CLOCKS and writes body().
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0)
    SEED = 1
    FORMAT = framing.QPSK
    CLOCKS = 40000
    PROBE = True
    PROBE_UNITS = UNITS
    # False leaves the ADC idle after reset, so that body() can program the block before the first beat
    START_ADC = True

    def make_gaps(self):
        return env.GapPlan()

    def build_phase(self):
        self.bench = Bench(cocotb.top, self.CHANNEL, self.SEED, self.FORMAT, self.make_gaps(),
                           probe_units=self.PROBE_UNITS, name=type(self).__name__)
        ConfigDB().set(None, "*", "BENCH", self.bench)
        self.env = env.TopEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.bench.start(probe=self.PROBE, adc=self.START_ADC)
            await timed(self.bench.dut, self.body(), self.CLOCKS)
        finally:
            self.bench.stop()
            self.drop_objection()

    async def body(self):
        raise NotImplementedError
