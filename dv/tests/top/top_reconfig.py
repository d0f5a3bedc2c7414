"""Directed hitless reconfiguration cases."""

import dataclasses

import numpy as np
import pyuvm
from scipy import special
from cocotb.triggers import ClockCycles

from zmdv import boundary, channel, coeffs, env, framing, regs

from .bench import METRO, TopTest

SEED_QPSK_METRO = 1101
SEED_16QAM_METRO = 1601
SNR_DB = 20.0

_NAMES = regs.load()
REG_COMMIT_CANCEL = regs.REG_COMMIT_CANCEL
COMMIT_CANCELLED = 1 << _NAMES["ZM_COMMIT_CANCELLED"]
COMMIT_INFLIGHT = 1 << _NAMES["ZM_COMMIT_INFLIGHT"]
REG_ACT_FORMAT = _NAMES["ZM_REG_ACT_FORMAT"]
REG_ACT_NPHASE = _NAMES["ZM_REG_ACT_NPHASE"]
REG_ACT_CD_BANK = _NAMES["ZM_REG_ACT_CD_BANK"]
TAG_TRN = _NAMES["ZM_TAG_TRN"]
TAG_MOVED = _NAMES["ZM_TAG_MOVED"]
LEAD_MASK = 0x1FF
FLAGS_MASK = 0xFF
FRAME_BEAT = 16
FRAME_BEAT_MASK = 0xFFF
FRAME_REBASES = 28
# Every cpr window that holds a switch lies inside this many symbols of it,
# twice the largest half-length of CPR_CTRL.HALF, rounded up.
WINDOW = 32
MAX_BER_16QAM = 1e-4

SAMPLE_UNITS = ("ig", "cd", "tr")
SYMBOL_UNITS = ("mi", "sy", "fo", "cp")


def flags(status):
    names = ["ARMED", "INFLIGHT", "DONE", "DEFERRED", "REFUSED", "UNLOCKED", "OFFBOUND", "CANCELLED"]
    text = "|".join(n for k, n in enumerate(names) if status >> k & 1) or "none"
    return f"0x{status:08x} ({text}, SF {status >> 16})"


def tag_field(tag, lsb, width):
    return (tag >> lsb) & ((1 << width) - 1)


class TokenMonitor:
    """Token bits on every unit boundary and the LLR framing, per clock.

    It is sampled by the ADC driver after the decoder model, so its clock
    numbers are those of the decoder model.
    """

    def __init__(self, dut, decoder):
        self.decoder = decoder
        self.missing = []
        self.readers = {}
        for unit in SAMPLE_UNITS:
            self._add(dut, unit, f"{unit}_valid", f"{unit}_sb")
        for unit in SYMBOL_UNITS:
            self._add(dut, unit, f"{unit}_valid", f"{unit}_tag")
        self.adc_valid = env.adc_port(dut, "adc_valid")
        self.adc_valid_before = 0
        self.cm_tok = self._handle(dut, "cm_tok")
        self.dm_tok = self._handle(dut, "dm_tok")
        self.bank_lock = self._handle(dut, "cm_bank_lock")
        self.sy_rebase = self._handle(dut, "sy_rebase")
        self.llr = (dut.llr_valid, dut.llr_sof, dut.llr_format)
        self.beats = {unit: 0 for unit in self.readers}
        self.tokens = {unit: [] for unit in self.readers}
        self.injected = []
        self.left_demap = []
        self.llr_beats = []
        self.rebases = []
        self.lock_clocks = 0

    def _handle(self, dut, name):
        handle = getattr(dut, name, None)
        if handle is None:
            self.missing.append(name)
        return handle

    def _add(self, dut, unit, valid, bus):
        valid_handle = self._handle(dut, valid)
        bus_handle = self._handle(dut, bus)
        if valid_handle is not None and bus_handle is not None:
            self.readers[unit] = (valid_handle, bus_handle._handle.get_signal_val_binstr)

    def sample(self):
        clock = self.decoder.clock
        for unit, (valid, read) in self.readers.items():
            if not int(valid.value):
                continue
            bits = read()
            if bits[-1] == "1":
                self.tokens[unit].append((clock, self.beats[unit], int(bits, 2)))
            self.beats[unit] += 1
        # cm_tok marks the ADC beat of the clock before
        if self.cm_tok is not None and int(self.cm_tok.value) and self.adc_valid_before:
            self.injected.append(clock - 1)
        self.adc_valid_before = int(self.adc_valid.value)
        if self.dm_tok is not None and int(self.dm_tok.value):
            self.left_demap.append(clock)
        if self.sy_rebase is not None and int(self.sy_rebase.value):
            self.rebases.append(clock)
        if self.bank_lock is not None and int(self.bank_lock.value):
            self.lock_clocks += 1
        valid, sof, fmt = self.llr
        if int(valid.value):
            self.llr_beats.append((clock, int(sof.value), int(fmt.value)))

    def mark(self):
        """Counts of every record, to look at what a later step adds."""
        return ({unit: len(tokens) for unit, tokens in self.tokens.items()},
                len(self.injected), len(self.left_demap), len(self.llr_beats))


class ReconfigTest(TopTest):
    """Fixed-tap lock at 20 dB on the METRO channel, then directed commits."""

    CHANNEL = channel.ChannelConfig(snr_db=SNR_DB, **METRO)
    SEED = SEED_QPSK_METRO
    FORMAT = framing.QPSK
    CLOCKS = 12 * 2048 * 3
    PROBE = False

    async def lock(self):
        bench = self.bench
        self.tokens = TokenMonitor(bench.dut, bench.decoder)
        if self.tokens.missing:
            bench.log(f"token monitor: signals not in zm_top: {', '.join(self.tokens.missing)}")
        bench.adc.monitors.append(self.tokens)
        await bench.acquire(frames=4)
        await bench.run_frames(0.3)
        self.lead = (await bench.apb.read_ok(regs.REG_COMMIT_LEAD)) & LEAD_MASK
        bench.log(f"COMMIT_LEAD {self.lead} beats")
        assert 0 < self.lead < bench.beats_per_frame, f"COMMIT_LEAD {self.lead} out of range"

    async def frame(self):
        value = await self.bench.apb.read_ok(regs.REG_FRAME)
        return value & 0xFFFF, (value >> FRAME_BEAT) & FRAME_BEAT_MASK, value >> FRAME_REBASES

    async def commit_status(self):
        return await self.bench.apb.read_ok(regs.REG_COMMIT_STATUS)

    async def wait_done(self, frames):
        """Poll COMMIT_STATUS until DONE; fail after frames superframes."""
        bench = self.bench
        for _ in range(frames * 8):
            status = await self.commit_status()
            if status & regs.COMMIT_DONE:
                bench.log(f"commit done, status {flags(status)}")
                return status
            await ClockCycles(bench.dut.clk, bench.beats_per_frame // 8)
        raise AssertionError(f"commit not done within {frames} superframes, status {flags(status)}")

    async def write_commit(self, target):
        result = await self.bench.apb.write(regs.REG_COMMIT, target)
        self.bench.log(f"COMMIT {target} written, pslverr {int(result.slverr)}")
        return result

    async def wait_beat(self, remaining):
        """Wait until the last beat that left sync is remaining beats before the next superframe."""
        bench = self.bench
        while True:
            sf, beat, _ = await self.frame()
            left = bench.beats_per_frame - beat
            if left <= remaining:
                if left > remaining - 16:
                    return sf, left
                # passed the window while polling: take the next superframe
            await ClockCycles(bench.dut.clk, 2)

    def check_tokens(self, mark, target, moved=False):
        """One token at every unit since mark, on beat 0 of target from the sync output on."""
        bench = self.bench
        monitor = self.tokens
        counts, injected, left, _ = mark
        new = {unit: monitor.tokens[unit][counts[unit]:] for unit in monitor.tokens}
        assert len(monitor.injected) - injected == 1, f"{len(monitor.injected) - injected} tokens injected, expected 1"
        assert len(monitor.left_demap) - left == 1, f"dm_tok pulsed {len(monitor.left_demap) - left} times, expected 1"
        for unit, tokens in new.items():
            assert len(tokens) == 1, f"{unit}: {len(tokens)} token beats, expected 1"
        for unit in ("sy", "fo", "cp"):
            if unit not in new:
                continue
            clock, ordinal, tag = new[unit][0]
            sf = tag_field(tag, regs.TAG_SF, regs.SF_W)
            beat = tag_field(tag, regs.TAG_BEAT, regs.BEAT_W)
            bench.log(f"{unit}: token at clock {clock} on superframe {sf} beat {beat}, moved {tag >> TAG_MOVED & 1}")
            if moved:
                continue
            assert (sf, beat) == (target, 0), f"{unit}: token on superframe {sf} beat {beat}, expected {target} beat 0"
            assert tag >> regs.TAG_SOF & 1 and tag >> TAG_TRN & 1, f"{unit}: token beat is not the training start"
            assert not tag >> TAG_MOVED & 1, f"{unit}: token flagged as moved without a rebase"
        # mimo leaves the frame fields to sync, which passes beats one for one
        if "mi" in new and "sy" in new:
            assert new["mi"][0][1] == new["sy"][0][1], \
                f"token on mimo beat {new['mi'][0][1]} but on sync beat {new['sy'][0][1]}"
        return new

    def check_llr_switch(self, mark, fmt):
        """The LLR beat that carries the token starts a superframe in format fmt, the beat before is in the other."""
        monitor = self.tokens
        left_clock = monitor.left_demap[mark[2]]
        beats = monitor.llr_beats[mark[3]:]
        index = next((k for k, (clock, _, _) in enumerate(beats) if clock == left_clock), None)
        assert index is not None, f"no LLR beat in the clock of dm_tok ({left_clock})"
        clock, sof, fmt_seen = beats[index]
        self.bench.log(f"LLR beat at dm_tok clock {clock}: sof {sof}, format {fmt_seen}")
        assert sof, "the token beat leaves demap without llr_sof"
        assert fmt_seen == fmt, f"llr_format {fmt_seen} on the token beat, expected {fmt}"
        return beats, index

    def check_straddle(self, switches):
        """Zero symbol errors in the WINDOW data symbols each side of every switch."""
        bench = self.bench
        decoder = bench.decoder
        for clock in switches:
            after = next((k for k, f in enumerate(decoder.frames) if f["start_clock"] == clock), None)
            assert after is not None and after > 0, f"no output superframe starts at the switch clock {clock}"
            errors = 0
            for index, positions in ((after - 1, framing.DATA_POS[-WINDOW:]),
                                     (after, framing.DATA_POS[:WINDOW])):
                beats = decoder.frames[index]["beats"]
                assert beats == bench.beats_per_frame, \
                    f"output superframe {index} at the switch at clock {clock} has {beats} beats, not a whole superframe"
                sent, _ = decoder.compare(bench.link.optical.frames, index)
                assert sent is not None, f"output superframe {index} matches no sent superframe"
                llrs = decoder.frame_llrs(index)
                nbits = framing.bits_per_symbol(decoder.frames[index]["format"])
                hard = (llrs[:, positions, :nbits] < 0).astype(np.uint8)
                wrong = np.any(hard != bench.link.optical.frames[sent].bits[:, positions, :nbits], axis=2)
                for pol, symbol in zip(*np.nonzero(wrong)):
                    bench.log(f"  symbol error: output superframe {index}, pol {'XY'[pol]}, symbol {positions[symbol]}")
                errors += int(wrong.sum())
            bench.log(f"switch at clock {clock}: {errors} symbol errors in {WINDOW} data symbols each side")
            assert errors == 0, f"{errors} symbol errors across the switch at clock {clock}"

    async def nphase_commit(self, nphase, target):
        bench = self.bench
        await bench.apb.write_ok(regs.REG_SH_NPHASE, nphase)
        return await self.write_commit(target)


@pyuvm.test()
class CommitOnTraining(ReconfigTest):
    """A commit written just ahead of its lead time switches on symbol 0 of the next superframe."""

    async def body(self):
        bench = self.bench
        await self.lock()
        await bench.apb.write_ok(regs.REG_SH_NPHASE, 16)
        sf, left = await self.wait_beat(self.lead + 64)
        target = (sf + 1) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.write_commit(target)
        assert not result.slverr, "commit refused"
        bench.log(f"written with {left} beats left in superframe {sf}, lead {self.lead}")
        status = await self.wait_done(3)
        assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
        assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
            f"status {flags(status)}"
        self.check_tokens(mark, target)
        self.check_llr_switch(mark, framing.QPSK)
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 16, f"ACT_NPHASE {active}, expected 16"
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=2, max_ber=0.0)


@pyuvm.test()
class CommitUnlocked(ReconfigTest):
    """A commit during loss of signal is applied on the flywheel count and flagged UNLOCKED."""

    async def body(self):
        bench = self.bench
        await self.lock()
        bench.adc.flush()
        bench.link.adc.mode = "zero"
        await ClockCycles(bench.dut.clk, 3000)
        value, state = await bench.status()
        bench.log(f"input all zero: status 0x{value:08x}")
        assert not value & regs.STATUS_LOCKED, "still locked without signal"
        sf, _, _ = await self.frame()
        target = (sf + 2) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.nphase_commit(16, target)
        assert not result.slverr, "commit refused"
        status = await self.wait_done(4)
        assert status & regs.COMMIT_UNLOCKED, f"commit while unlocked not flagged UNLOCKED: {flags(status)}"
        assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
        assert not status & regs.COMMIT_OFFBOUND, f"status {flags(status)}"
        self.check_tokens(mark, target)
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 16, f"ACT_NPHASE {active}, expected 16"
        bench.adc.flush()
        bench.link.adc.mode = "signal"


@pyuvm.test()
class CommitAcrossRebase(ReconfigTest):
    """A timing step makes sync search and rebase while a commit is armed; the commit is checked again."""

    JUMP_SAMPLES = 26
    CLOCKS = 16 * 2048 * 3

    async def body(self):
        bench = self.bench
        await self.lock()
        sf, _, rebases = await self.frame()
        target = (sf + 6) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.nphase_commit(16, target)
        assert not result.slverr, "commit refused"
        bench.adc.flush()
        bench.link.adc.jump(self.JUMP_SAMPLES)
        bench.log(f"sampling time stepped by {self.JUMP_SAMPLES} T/2 with the commit armed for {target}")
        status = await self.wait_done(9)
        _, _, rebases_after = await self.frame()
        bench.log(f"rebases {rebases} before, {rebases_after} after")
        assert rebases_after != rebases, "no rebase while the commit was armed, the case did not happen"
        tokens = self.check_tokens(mark, target, moved=True)
        final = status >> 16
        clock, _, tag = tokens["sy"][0]
        where = (tag_field(tag, regs.TAG_SF, regs.SF_W), tag_field(tag, regs.TAG_BEAT, regs.BEAT_W))
        if status & regs.COMMIT_DEFERRED:
            assert (final - target) & 0xFFFF < 0x8000 and final != target, f"deferred backwards: {flags(status)}"
        else:
            assert final == target, f"target changed without DEFERRED: {flags(status)}"
        moved = bool(tag >> TAG_MOVED & 1)
        if status & regs.COMMIT_OFFBOUND:
            assert moved, "OFFBOUND without the moved bit on the token"
            assert where != (final, 0), "OFFBOUND set but the token left sync on beat 0 of the target"
        else:
            assert not moved, f"token moved but OFFBOUND clear: {flags(status)}"
            assert where == (final, 0), f"token left sync on {where}, expected ({final}, 0)"
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 16, f"ACT_NPHASE {active}, expected 16"


@pyuvm.test()
class TokenInFlightAcrossRebase(ReconfigTest):
    """A timing step sized so that sync rebases while the token is between the ADC and the mimo output.

    The step moves the training J beats earlier by the old count, and the
    rebase comes some beats after that training, so with J about half the
    lead time the rebase beat falls inside the token's flight. Each try
    arms a commit on the first boundary after the search starts and repeats
    while no rebase has come.
    """

    CLOCKS = 16 * 2048 * 3
    TRIES = 4

    async def body(self):
        bench = self.bench
        await self.lock()
        early = self.lead // 2 + 16
        jump = early * 2 * bench.p + 6
        bench.adc.flush()
        bench.link.adc.jump(jump)
        bench.log(f"sampling time stepped by {jump} T/2: training {early} beats early, lanes moved by 3")
        for _ in range(8 * 16):
            value, _ = await bench.status()
            if not value & regs.STATUS_FOUND:
                break
            await ClockCycles(bench.dut.clk, bench.beats_per_frame // 16)
        assert not value & regs.STATUS_FOUND, "sync still found eight superframes after the step"
        bench.log(f"frame search started, status 0x{value:08x}")
        for attempt in range(self.TRIES):
            sf, beat, _ = await self.frame()
            target = (sf + 1) & 0xFFFF if beat < bench.beats_per_frame - self.lead - 64 else (sf + 2) & 0xFFFF
            mark = self.tokens.mark()
            rebases = len(self.tokens.rebases)
            result = await self.nphase_commit(16 if attempt % 2 == 0 else 32, target)
            assert not result.slverr, "commit refused"
            status = await self.wait_done(4)
            inject = self.tokens.injected[mark[1]] if len(self.tokens.injected) > mark[1] else None
            done = self.tokens.left_demap[mark[2]]
            during = [c for c in self.tokens.rebases[rebases:] if inject is not None and inject <= c <= done]
            bench.log(f"try {attempt}: token injected at clock {inject}, left demap at {done}, "
                      f"rebases at {self.tokens.rebases[rebases:]}")
            if during or len(self.tokens.rebases) > rebases:
                break
        assert during, "no rebase while the token was in flight, the case did not happen"
        tokens = self.check_tokens(mark, target, moved=True)
        assert status & regs.COMMIT_OFFBOUND, f"token in flight across a rebase not flagged OFFBOUND: {flags(status)}"
        for unit in ("mi", "sy", "fo", "cp"):
            if unit in tokens:
                assert tokens[unit][0][2] >> TAG_MOVED & 1, f"{unit}: moved bit clear on the token"


@pyuvm.test()
class CommitTooClose(ReconfigTest):
    """A commit written inside the lead time of its boundary is deferred to the next superframe."""

    async def body(self):
        bench = self.bench
        await self.lock()
        await bench.apb.write_ok(regs.REG_SH_NPHASE, 16)
        margin = min(64, self.lead // 2)
        sf, left = await self.wait_beat(self.lead - margin)
        target = (sf + 1) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.write_commit(target)
        assert not result.slverr, "commit refused"
        bench.log(f"written with {left} beats left in superframe {sf}, lead {self.lead}")
        status = await self.wait_done(4)
        expected = (target + 1) & 0xFFFF
        assert status & regs.COMMIT_DEFERRED, f"commit inside the lead time not deferred: {flags(status)}"
        assert status >> 16 == expected, f"applied on superframe {status >> 16}, expected {expected}"
        assert not status & (regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), f"status {flags(status)}"
        self.check_tokens(mark, expected)
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 16, f"ACT_NPHASE {active}, expected 16"
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=2, max_ber=0.0)


@pyuvm.test()
class SecondCommitRefused(ReconfigTest):
    """A second commit while one is armed is refused; a shadow write leaves the pending bank alone."""

    async def body(self):
        bench = self.bench
        await self.lock()
        sf, _, _ = await self.frame()
        target = (sf + 3) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.nphase_commit(16, target)
        assert not result.slverr, "first commit refused"
        await bench.apb.write_ok(regs.REG_SH_NPHASE, 32)
        second = await self.write_commit((sf + 2) & 0xFFFF)
        assert second.slverr, "second commit while armed accepted"
        status = await self.commit_status()
        bench.log(f"after the second commit: {flags(status)}")
        assert status & regs.COMMIT_REFUSED, f"REFUSED not set: {flags(status)}"
        assert status & regs.COMMIT_ARMED, f"first commit no longer armed: {flags(status)}"
        assert status >> 16 == target, f"target changed to {status >> 16}"
        readback = (await bench.apb.read_ok(regs.REG_COMMIT)) & 0xFFFF
        assert readback == target, f"COMMIT reads {readback}, expected {target}"
        status = await self.wait_done(5)
        assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
        assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
            f"status {flags(status)}"
        self.check_tokens(mark, target)
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 16, f"ACT_NPHASE {active}, expected the first commit's 16"
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=2, max_ber=0.0)


@pyuvm.test()
class CancelBeforeToken(ReconfigTest):
    """A commit cancelled while armed injects no token and changes no field."""

    async def body(self):
        bench = self.bench
        await self.lock()
        sf, _, _ = await self.frame()
        target = (sf + 2) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.nphase_commit(16, target)
        assert not result.slverr, "commit refused"
        await ClockCycles(bench.dut.clk, 64)
        cancel = await bench.apb.write(REG_COMMIT_CANCEL, 1)
        assert not cancel.slverr, "cancel of an armed commit refused"
        status = await self.commit_status()
        bench.log(f"after cancel: {flags(status)}")
        assert status & COMMIT_CANCELLED, f"CANCELLED not set: {flags(status)}"
        assert not status & (regs.COMMIT_ARMED | COMMIT_INFLIGHT), f"still armed or in flight: {flags(status)}"
        await bench.run_frames(2.5)
        status = await self.commit_status()
        assert not status & regs.COMMIT_DONE, f"cancelled commit done: {flags(status)}"
        counts, injected, left, _ = mark
        assert len(self.tokens.injected) == injected, "token injected after cancel"
        assert len(self.tokens.left_demap) == left, "dm_tok after cancel"
        for unit, tokens in self.tokens.tokens.items():
            assert len(tokens) == counts[unit], f"{unit}: token beat after cancel"
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        assert active == 32, f"ACT_NPHASE {active} after cancel, expected 32"
        bench.check_decoder(min_frames=2, max_ber=0.0)


@pyuvm.test()
class CdBankRefusal(ReconfigTest):
    """Writes to the active bank, and to either bank while a commit is armed or in flight, are refused."""

    CLOCKS = 14 * 2048 * 3

    async def bank_write(self, bank, index, value):
        return await self.bench.apb.write(regs.WIN_CD_BASE + 4 * (bank * regs.CD_BANK_WORDS + index), value)

    async def bank_read(self, bank, index):
        return await self.bench.apb.read_ok(regs.WIN_CD_BASE + 4 * (bank * regs.CD_BANK_WORDS + index))

    async def expect_refused(self, bank, index, when):
        before = await self.bank_read(bank, index)
        result = await self.bank_write(bank, index, before ^ 0x0001_0001)
        after = await self.bank_read(bank, index)
        self.bench.log(f"{when}: bank {bank} word {index} write pslverr {int(result.slverr)}, "
                       f"0x{before:08x} before, 0x{after:08x} after")
        assert result.slverr, f"{when}: write to bank {bank} accepted"
        assert after == before, f"{when}: bank {bank} word {index} changed by a refused write"

    async def expect_accepted(self, bank, index, when):
        before = await self.bank_read(bank, index)
        result = await self.bank_write(bank, index, before ^ 0x0001_0001)
        after = await self.bank_read(bank, index)
        restore = await self.bank_write(bank, index, before)
        self.bench.log(f"{when}: bank {bank} word {index} write pslverr {int(result.slverr)}, read back 0x{after:08x}")
        assert not result.slverr and not restore.slverr, f"{when}: write to the inactive bank {bank} refused"
        assert after == before ^ 0x0001_0001, f"{when}: bank {bank} word {index} reads 0x{after:08x}"
        assert await self.bank_read(bank, index) == before, f"{when}: bank {bank} word {index} not restored"

    async def body(self):
        bench = self.bench
        await self.lock()
        active = (await bench.apb.read_ok(REG_ACT_CD_BANK)) & 1
        inactive = 1 - active
        bench.log(f"active CD bank {active}")
        await self.expect_refused(active, 5, "no commit")
        await self.expect_accepted(inactive, 5, "no commit")

        # armed
        sf, _, _ = await self.frame()
        target = (sf + 3) & 0xFFFF
        mark = self.tokens.mark()
        result = await self.write_commit(target)
        assert not result.slverr, "commit refused"
        for bank in (active, inactive):
            await self.expect_refused(bank, 7, "armed")
        status = await self.commit_status()
        assert status & regs.COMMIT_ARMED, f"commit no longer armed during the writes: {flags(status)}"

        # in flight
        for _ in range(4 * bench.beats_per_frame):
            status = await self.commit_status()
            if status & (COMMIT_INFLIGHT | regs.COMMIT_DONE):
                break
        assert status & COMMIT_INFLIGHT, f"in-flight state not seen: {flags(status)}"
        for bank in (active, inactive):
            await self.expect_refused(bank, 9, "in flight")
        status = await self.commit_status()
        bench.log(f"after the in-flight writes: {flags(status)}")
        status = await self.wait_done(3)
        assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
            f"status {flags(status)}"
        self.check_tokens(mark, target)

        # after done
        assert (await bench.apb.read_ok(REG_ACT_CD_BANK)) & 1 == active, "active bank changed"
        await self.expect_refused(active, 11, "after done")
        await self.expect_accepted(inactive, 11, "after done")
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=2, max_ber=0.0)


@pyuvm.test()
class PhaseCountUnderTraffic(ReconfigTest):
    """Test-phase count 32 to 16 and back under 16QAM, bit-exact in cpr and with no symbol error around either switch."""

    SEED = SEED_16QAM_METRO
    FORMAT = framing.QAM16
    CLOCKS = 14 * 2048 * 3
    PROBE = True
    PROBE_UNITS = ("cpr",)

    async def body(self):
        bench = self.bench
        await self.lock()
        switches = []
        for nphase in (16, 32):
            sf, _, _ = await self.frame()
            target = (sf + 2) & 0xFFFF
            mark = self.tokens.mark()
            result = await self.nphase_commit(nphase, target)
            assert not result.slverr, "commit refused"
            status = await self.wait_done(4)
            assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
            assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
                f"status {flags(status)}"
            self.check_tokens(mark, target)
            self.check_llr_switch(mark, framing.QAM16)
            active = await bench.apb.read_ok(REG_ACT_NPHASE)
            assert active == nphase, f"ACT_NPHASE {active}, expected {nphase}"
            switches.append(self.tokens.left_demap[mark[2]])
        await bench.run_frames(1.2)
        self.check_cpr_model()
        self.check_straddle(switches)
        bench.check_decoder(min_frames=3, max_ber=MAX_BER_16QAM)

    def check_cpr_model(self):
        """cpr against its bit-exact model across both switches."""
        bench = self.bench
        mismatch, summary = boundary.check("cpr", bench.probe.records, bench.p, bench.ntaps, bench.nphases)
        bench.log(f"boundary cpr: {mismatch or 'matches the model'} ({summary})")
        assert mismatch is None, f"cpr departs from its model: {mismatch}"

@pyuvm.test()
class FormatChangeOnTarget(ReconfigTest):
    """QPSK to 16QAM under traffic; llr_format switches on the sof beat of the programmed superframe."""

    PROBE = True
    PROBE_UNITS = ("cpr", "demap", "mon")
    CLOCKS = 14 * 2048 * 3

    async def body(self):
        bench = self.bench
        await self.lock()
        await bench.run_frames(1.0)
        offset = bench.counter_offset()
        bench.log(f"receiver superframe index = sent index + {offset}")
        sent_target = len(bench.link.optical.frames) + 1
        target = (sent_target + offset) & 0xFFFF
        bench.link.tx.set_format_from(sent_target, framing.QAM16)
        sf, _, _ = await self.frame()
        ahead = (target - sf) & 0xFFFF
        assert 0 < ahead < 8, f"target superframe {target} is {ahead} ahead of {sf}"
        mark = self.tokens.mark()
        await bench.apb.write_ok(regs.REG_SH_FORMAT, framing.QAM16)
        result = await self.write_commit(target)
        assert not result.slverr, "commit refused"
        status = await self.wait_done(ahead + 3)
        assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
        assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
            f"status {flags(status)}"
        self.check_tokens(mark, target)
        beats, index = self.check_llr_switch(mark, framing.QAM16)
        formats = [fmt for _, _, fmt in beats]
        assert index > 0 and all(fmt == framing.QPSK for fmt in formats[:index]), "16QAM LLR beat before the token"
        assert all(fmt == framing.QAM16 for fmt in formats[index:]), "QPSK LLR beat after the token"
        active = await bench.apb.read_ok(REG_ACT_FORMAT)
        assert active == framing.QAM16, f"ACT_FORMAT {active}, expected 16QAM"
        await bench.run_frames(2.2)
        value, _ = await bench.status()
        assert value & regs.STATUS_LOCKED, "lock lost across the format change"

        # the first 16QAM output superframe is the programmed one
        first = next((k for k, f in enumerate(bench.decoder.frames) if f["format"] == framing.QAM16), None)
        assert first is not None, "no 16QAM superframe on the output"
        sent, ber = bench.decoder.compare(bench.link.optical.frames, first)
        bench.log(f"first 16QAM output superframe {first} is sent superframe {sent} (programmed {sent_target}), "
                  f"BER {ber:.2e}")
        assert sent == sent_target, f"format changed on sent superframe {sent}, programmed {sent_target}"
        self.check_straddle([self.tokens.left_demap[mark[2]]])

        # 16QAM at 20 dB has a noise floor of a few symbol errors a superframe, QPSK none
        bench.check_decoder(min_frames=3, max_ber=MAX_BER_16QAM)
        for index, frame in enumerate(bench.decoder.frames[:first]):
            if frame["beats"] == bench.beats_per_frame:
                _, ber = bench.decoder.compare(bench.link.optical.frames, index)
                assert ber == 0.0, f"QPSK output superframe {index} before the change has BER {ber:.2e}"
        bench.check_boundaries()


SEED_RANDOM = 4101
RANDOM_SNR_DB = 22.0
RANDOM_COMMITS = 50
# A second CD set a few ps/nm off the channel, so that a bank switch changes
# the cdeq output and its model sees the switch beat.
BANK_ZERO_OFFSET_PS_NM = 6.0
SEQ_LOCKED = regs.SEQ_LOCKED
REG_SH = {name: _NAMES[f"ZM_REG_SH_{name.upper()}"] for name in
          ("format", "cd_bank", "taps", "mu", "tr_gain", "foe_gain", "nphase")}
REG_ACT = {name: _NAMES[f"ZM_REG_ACT_{name.upper()}"] for name in REG_SH}
# Shift ranges drawn for the loops, each within two of its reset shift, except that the DD and tracker shifts
# are drawn only at their reset value or slower (DD 8 to 12, tracker 6 to 10), because DD shifts of 4 and 5 and
# a tracker shift of 4 lose lock in 16QAM at 22 dB.
MU_RANGES = ((4, 8), (6, 10), (8, 12), (6, 10))
TR_GAIN_RANGES = ((6, 10), (12, 16))
FOE_GAIN_RANGES = ((4, 8), (10, 14))
FIELD_ODDS = {"format": 0.3, "cd_bank": 0.4, "taps": 0.5, "mu": 0.5, "tr_gain": 0.5, "foe_gain": 0.5, "nphase": 0.4}


class StateWatch:
    """Sequencer state changes, per clock."""

    def __init__(self, dut, decoder):
        self.decoder = decoder
        self.state = dut.seq_state
        self.changes = []
        self.last = None

    def sample(self):
        state = int(self.state.value)
        if state != self.last:
            self.changes.append((self.decoder.clock, state))
            self.last = state


def draw_fields(rng, current, ntaps, nphases):
    """A random non-empty set of committed fields, each with a new value."""
    while True:
        chosen = [name for name, odds in FIELD_ODDS.items() if rng.random() < odds]
        if chosen:
            break
    fields = {}
    for name in chosen:
        old = current[name]
        if name in ("format", "cd_bank"):
            fields[name] = 1 - old
        elif name == "taps":
            fields[name] = int(rng.choice([t for t in range(7, ntaps + 1, 2) if t != old]))
        elif name == "nphase":
            fields[name] = int(rng.choice([n for n in (16, 32, 64) if n <= nphases and n != old]))
        else:
            ranges = {"mu": MU_RANGES, "tr_gain": TR_GAIN_RANGES, "foe_gain": FOE_GAIN_RANGES}[name]
            while True:
                shifts = [int(rng.integers(low, high + 1)) for low, high in ranges]
                if name == "mu":
                    value = sum(s << (4 * k) for k, s in enumerate(shifts))
                else:
                    value = shifts[0] | shifts[1] << 8
                if value != old:
                    break
            fields[name] = value
    return fields


@pyuvm.test()
class RandomCommits(ReconfigTest):
    """Fifty random commits under blind-adapted traffic at 22 dB, one per superframe.

    Every commit targets the first superframe that the channel has not sent
    yet, so a format change is scheduled at the transmitter on the same
    superframe. The field values are drawn from the legal range of each field,
    the loop shifts from the ranges above.
    """

    CHANNEL = channel.ChannelConfig(snr_db=RANDOM_SNR_DB, **METRO)
    SEED = SEED_RANDOM
    FORMAT = framing.QPSK
    PROBE = True
    COMMITS = RANDOM_COMMITS
    CLOCKS = (RANDOM_COMMITS * 2 + 20) * 2048

    async def blind_lock(self):
        from .top_blind import blind_acquire

        bench = self.bench
        self.tokens = TokenMonitor(bench.dut, bench.decoder)
        if self.tokens.missing:
            bench.log(f"token monitor: signals not in zm_top: {', '.join(self.tokens.missing)}")
        self.watch = StateWatch(bench.dut, bench.decoder)
        bench.adc.monitors += [self.tokens, self.watch]
        await blind_acquire(bench, frames=4)
        await bench.run_frames(1.2)

        # load bank 0 with a set a few ps/nm off the channel
        cfg = dataclasses.replace(bench.cfg, cd_ps_nm=bench.cfg.cd_ps_nm + BANK_ZERO_OFFSET_PS_NM)
        words, _ = coeffs.cd_bank(cfg, bench.p)
        base = regs.WIN_CD_BASE
        for index, word in enumerate(words):
            await bench.apb.write_ok(base + 4 * index, word)
        bench.log(f"CD bank 0: {len(words)} coefficients for {cfg.cd_ps_nm} ps/nm written")
        self.lead = (await bench.apb.read_ok(regs.REG_COMMIT_LEAD)) & LEAD_MASK
        self.offset = bench.counter_offset()
        self.cause = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"COMMIT_LEAD {self.lead} beats, receiver superframe = sent superframe + {self.offset}, "
                  f"CAUSE 0x{self.cause:08x}")

    async def body(self):
        bench = self.bench
        await self.blind_lock()
        locked_from = self.watch.changes[-1][0]
        assert self.watch.last == SEQ_LOCKED, "not LOCKED after acquisition"
        rng = np.random.default_rng(self.SEED + 100)
        current = {name: await bench.apb.read_ok(REG_ACT[name]) for name in REG_SH}
        bench.log("active fields: " + ", ".join(f"{k} 0x{v:x}" for k, v in current.items()))
        counts = {name: 0 for name in REG_SH}
        directions = {(framing.QPSK, framing.QAM16): 0, (framing.QAM16, framing.QPSK): 0}
        failures = []
        switches = []
        self.commits = []
        for number in range(self.COMMITS):
            fields = draw_fields(rng, current, bench.ntaps, bench.nphases)
            for name, value in fields.items():
                await bench.apb.write_ok(REG_SH[name], value)

            # target the first superframe the channel has not generated yet,
            # or the one after when its first beat is about to be sampled
            sent_target = len(bench.link.optical.frames)
            link = bench.link
            start = 2 * sent_target * framing.SF_LEN + link.optical.delay
            if (start - link.adc.time) / (2 * bench.p) < 64:
                sent_target += 1
            target = (sent_target + self.offset) & 0xFFFF
            if "format" in fields:
                bench.link.tx.set_format_from(sent_target, fields["format"])
            sf, beat, _ = await self.frame()
            mark = self.tokens.mark()
            result = await self.write_commit(target)
            text = ", ".join(f"{k} 0x{v:x}" for k, v in fields.items())
            bench.log(f"commit {number + 1}/{self.COMMITS} for superframe {target} (sync at {sf} beat {beat}): {text}")
            if result.slverr:
                failures.append(f"commit {number + 1}: refused")
                break
            self.commits.append((target, fields))
            status = await self.wait_done(((target - sf) & 0xFFFF) + 2)
            try:
                assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
                assert not status & (regs.COMMIT_DEFERRED | regs.COMMIT_OFFBOUND | regs.COMMIT_UNLOCKED), \
                    f"status {flags(status)}"
                self.check_tokens(mark, target)
                fmt = fields.get("format", current["format"])
                self.check_llr_switch(mark, fmt)
                switches.append(self.tokens.left_demap[mark[2]])
                for name in REG_SH:
                    want = fields.get(name, current[name])
                    active = await bench.apb.read_ok(REG_ACT[name])
                    assert active == want, f"ACT_{name.upper()} 0x{active:x}, expected 0x{want:x}"
            except AssertionError as error:
                failures.append(f"commit {number + 1} (superframe {target}, {text}): {error}")
                bench.log(f"commit {number + 1} FAILED: {error}")
            if "format" in fields:
                directions[(current["format"], fields["format"])] += 1
            for name in fields:
                counts[name] += 1
            current.update(fields)
            if self.watch.last != SEQ_LOCKED:
                failures.append(f"lock lost after commit {number + 1}, state {self.watch.last}")
                break
        await bench.run_frames(1.3)

        # count the commits of each field
        bench.log("commits per field: " + ", ".join(f"{k} {v}" for k, v in counts.items())
                  + f"; format QPSK to 16QAM {directions[(0, 1)]}, 16QAM to QPSK {directions[(1, 0)]}")
        uncovered = [name for name, count in counts.items() if not count]
        uncovered += [f"format {a} to {b}" for (a, b), count in directions.items() if not count]
        if uncovered:
            failures.append(f"fields never committed: {', '.join(uncovered)}")

        # check for a loss of lock
        lost = [(clock, state) for clock, state in self.watch.changes if clock > locked_from]
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"state changes after lock: {lost}, CAUSE 0x{cause:08x}")
        if lost or cause != self.cause:
            failures.append(f"lock lost: state changes {lost[:4]}, CAUSE 0x{self.cause:08x} -> 0x{cause:08x}")

        # compare every unit with its model across every switch
        try:
            bench.check_boundaries()
        except Exception as error:  # a model that cannot replay the run must not hide the rest
            failures.append(f"boundary check: {error!r}")

        # count symbol errors around every switch and over the run
        try:
            self.check_straddle(switches)
        except AssertionError as error:
            failures.append(f"around a switch: {error}")
        errors = self.count_symbol_errors()
        self.explain_symbol_errors()
        if errors:
            failures.append(f"{sum(errors.values())} symbol errors in {len(errors)} output superframes: "
                            + ", ".join(f"{k}: {v}" for k, v in list(errors.items())[:8]))
        for line in failures:
            bench.log(f"FAILURE {line}")
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"

    def count_symbol_errors(self):
        """Symbol errors of every whole output superframe, by output index with its format."""
        bench = self.bench
        decoder = bench.decoder
        decoder.check_all()
        assert not decoder.errors, f"decoder model: {decoder.errors[:3]}"
        errors = {}
        whole = 0
        for index, frame in enumerate(decoder.frames):
            if frame["beats"] != bench.beats_per_frame:
                continue
            whole += 1
            sent, _ = decoder.compare(bench.link.optical.frames, index)
            assert sent is not None, f"output superframe {index} matches no sent superframe"
            nbits = framing.bits_per_symbol(frame["format"])
            hard = (decoder.frame_llrs(index)[:, framing.DATA_POS, :nbits] < 0).astype(np.uint8)
            wrong = int(np.any(hard != bench.link.optical.frames[sent].bits[:, framing.DATA_POS, :nbits], axis=2).sum())
            if wrong:
                errors[f"{index} ({'16QAM' if frame['format'] else 'QPSK'})"] = wrong
                bench.log(f"output superframe {index} (sent {sent}) has {wrong} symbol errors")
                bench.log_error_blocks(index, sent)
        bench.log(f"{whole} whole output superframes, symbol errors {errors or 'none'}")
        return errors

    def explain_symbol_errors(self):
        """Print each symbol error with its distance to every field's commits and the cpr output around it.

        The white-noise expectation of each 16QAM superframe is the sum over
        its data symbols of the Gaussian decision error probability at the
        error variance measured on that superframe's own data symbols.
        """
        bench = self.bench
        symbols, _ = bench.symbols.symbols()
        frame_of_beat = np.array([tag_field(tag, regs.TAG_SF, regs.SF_W) for _, tag in bench.symbols.beats])
        starts = {}
        beat_index = np.array([tag_field(tag, regs.TAG_BEAT, regs.BEAT_W) for _, tag in bench.symbols.beats])
        for beat in np.flatnonzero(beat_index == 0):
            if beat + bench.beats_per_frame <= beat_index.size:
                starts[int(frame_of_beat[beat])] = beat * bench.p
        half = 1.0 / np.sqrt(10.0)
        expected_total = 0.0
        seen_total = 0
        tail_total = np.zeros(2)
        tail_expected = np.zeros(2)

        # explain only the superframes that left whole as LLRs, so none from before the first lock
        whole = set()
        for index, frame in enumerate(bench.decoder.frames):
            if frame["beats"] == bench.beats_per_frame:
                whole.add(bench.decoder.compare(bench.link.optical.frames, index)[0])
        for frame in bench.link.optical.frames:
            if frame.fmt != framing.QAM16 or frame.index not in whole:
                continue
            received = (frame.index + self.offset) & 0xFFFF
            if received not in starts:
                continue
            start = starts[received]
            got = symbols[:, start + framing.DATA_POS]
            sent = frame.symbols[:, framing.DATA_POS]
            error = got - sent
            sigma = np.sqrt(np.mean(np.abs(error) ** 2, axis=1) / 2.0)
            snr = 10 * np.log10(np.mean(np.abs(sent) ** 2, axis=1) / (2 * sigma ** 2))
            inner_i = np.abs(sent.real) < 2 * half
            inner_q = np.abs(sent.imag) < 2 * half
            q = special.erfc(half / (sigma[:, None] * np.sqrt(2.0))) / 2.0
            p_i = np.where(inner_i, 2 * q, q)
            p_q = np.where(inner_q, 2 * q, q)
            expected = float(np.sum(1 - (1 - p_i) * (1 - p_q)))
            wrong = self.decided_wrong(got, sent, half)
            expected_total += expected
            seen_total += int(wrong.sum())

            # compare the tail beyond 3 and 4 sigma with a Gaussian per dimension
            parts = np.concatenate([error.real, error.imag], axis=1) / sigma[:, None]
            for k, level in enumerate((3.0, 4.0)):
                tail_total[k] += int(np.sum(np.abs(parts) > level))
                tail_expected[k] += parts.size * special.erfc(level / np.sqrt(2.0))
            bench.log(f"16QAM sent superframe {frame.index}: SNR X/Y {snr[0]:.2f}/{snr[1]:.2f} dB, "
                      f"white-noise symbol errors {expected:.2f}, decided wrong {int(wrong.sum())}")
            for pol, position in zip(*np.nonzero(wrong)):
                self.explain_one(received, pol, position, got[pol], sent[pol], error[pol], sigma[pol])
        bench.log(f"16QAM symbol errors: {seen_total} seen, {expected_total:.2f} expected from white noise; "
                  f"per-dimension errors beyond 3 and 4 sigma: {int(tail_total[0])} and {int(tail_total[1])} seen, "
                  f"{tail_expected[0]:.1f} and {tail_expected[1]:.2f} for a Gaussian")

    @staticmethod
    def decided_wrong(got, sent, half):
        def decide(value):
            return np.clip(np.floor(value / (2 * half)) + 0.5, -1.5, 1.5) * 2 * half

        return (np.abs(decide(got.real) - sent.real) > half) | (np.abs(decide(got.imag) - sent.imag) > half)

    def explain_one(self, received, pol, position, got, sent, error, sigma):
        bench = self.bench
        symbol = int(framing.DATA_POS[position])
        distances = {}
        for target, fields in self.commits:
            distance = ((received - target + 0x8000) & 0xFFFF) - 0x8000
            distance = distance * framing.SF_LEN + symbol
            for name in fields:
                if name not in distances or abs(distance) < abs(distances[name]):
                    distances[name] = distance
        bench.log(f"symbol error: superframe {received}, pol {'XY'[pol]}, symbol {symbol} (block "
                  f"{(symbol - framing.TRN_LEN) // framing.BLK_LEN}); nearest commit in symbols: "
                  + ", ".join(f"{k} {v:+d}" for k, v in sorted(distances.items())))
        around = slice(max(0, position - 6), position + 7)
        values = ", ".join(f"{abs(e) / sigma:.1f}" for e in error[around])
        bench.log(f"  cpr output {got[position]:.3f}, sent {sent[position]:.3f}, error {abs(error[position]) / sigma:.2f} "
                  f"sigma (I {error[position].real / sigma:+.2f}, Q {error[position].imag / sigma:+.2f}); "
                  f"error of the data symbols around it in sigma: {values}")
        block = (position // 63) * 63
        local = np.sqrt(np.mean(np.abs(error[block: block + 63]) ** 2) / 2.0)
        bench.log(f"  error RMS of its block {local / sigma:.2f} of the superframe's")


SEED_TRACKER_STEP = 4201
RST_MU = _NAMES["ZM_RST_MU"]
MU_TRK_LSB = _NAMES["ZM_MU_TRK"]
TRACKER_WORDS = range(256, 264)


@pyuvm.test()
class TrackerStepUnder16qam(RandomCommits):
    """16QAM at 22 dB after blind acquisition, then one commit of MU_TRK from its reset 6 to 7 alone.

    The test reads the tracker and rotation matrices through the tap window
    for a superframe before and after the commit and logs the spread of the
    diagonal of their product, the gain that each output sees.
    """

    FORMAT = framing.QAM16
    SEED = SEED_TRACKER_STEP
    PROBE = False
    RUN_FRAMES = 3
    CLOCKS = 14 * 2048 * 3
    TRK_SHIFT = 7

    async def matrix_gains(self, frames):
        """Diagonal of (tracker x rotation) read every 64 clocks for the given number of superframes."""
        bench = self.bench
        gains = []
        end = bench.adc.beats + int(frames * bench.beats_per_frame)
        while bench.adc.beats < end:
            values = []
            for index in TRACKER_WORDS:
                word = await bench.apb.read_ok(regs.WIN_TAP_BASE + 4 * index)
                re = word & 0xFFFF
                im = word >> 16
                values.append(complex(re - (re >> 15 << 16), im - (im >> 15 << 16)) / regs.TAP_ONE)
            product = np.array(values[:4]).reshape(2, 2) @ np.array(values[4:]).reshape(2, 2)
            gains.append(np.abs(np.diag(product)))
            await bench.clocks(64)
        gains = np.array(gains)
        return gains.mean(axis=0), gains.std(axis=0), gains.min(axis=0), gains.max(axis=0)

    async def body(self):
        bench = self.bench
        await self.blind_lock()
        locked_from = self.watch.changes[-1][0]
        assert self.watch.last == SEQ_LOCKED, "not LOCKED after acquisition"
        before = await self.matrix_gains(1)
        bench.log("diagonal of tracker x rotation at MU_TRK {}: mean {}, std {}, min {}, max {}".format(
            (RST_MU >> MU_TRK_LSB) & 0xF, *(np.round(v, 3) for v in before)))

        # commit the tracker step alone on the next superframe the channel has not sent
        mu = (RST_MU & ~(0xF << MU_TRK_LSB)) | (self.TRK_SHIFT << MU_TRK_LSB)
        await bench.apb.write_ok(REG_SH["mu"], mu)
        link = bench.link
        sent_target = len(link.optical.frames)
        if (2 * sent_target * framing.SF_LEN + link.optical.delay - link.adc.time) / (2 * bench.p) < 64:
            sent_target += 1
        target = (sent_target + self.offset) & 0xFFFF
        self.commits = [(target, {"mu": mu})]
        sf, _, _ = await self.frame()
        result = await self.write_commit(target)
        assert not result.slverr, "commit refused"
        status = await self.wait_done(((target - sf) & 0xFFFF) + 2)
        assert status >> 16 == target, f"applied on superframe {status >> 16}, programmed {target}"
        bench.log(f"MU_TRK {self.TRK_SHIFT} committed on superframe {target}, step sizes 0x{mu:04x}")

        after = await self.matrix_gains(self.RUN_FRAMES)
        bench.log("diagonal of tracker x rotation at MU_TRK {}: mean {}, std {}, min {}, max {}".format(
            self.TRK_SHIFT, *(np.round(v, 3) for v in after)))
        lost = [(clock, state) for clock, state in self.watch.changes if clock > locked_from]
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"state changes after lock: {lost}, CAUSE 0x{cause:08x}")
        failures = []
        if lost:
            failures.append(f"lock lost after the MU_TRK commit: state changes {lost[:4]}, CAUSE 0x{cause:08x}")
        try:
            errors = self.count_symbol_errors()
            self.explain_symbol_errors()
        except AssertionError as error:
            failures.append(f"output: {error}")
        else:
            if errors:
                failures.append(f"{sum(errors.values())} symbol errors by output superframe {errors}")
        assert not failures, "; ".join(failures)
