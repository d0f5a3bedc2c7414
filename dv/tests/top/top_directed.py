"""Directed top-level cases: deskew, pull-in, offsets, swap, slips, LOS and AGC recovery."""

import dataclasses

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from zmdv import channel, coeffs, framing, regs

from .bench import TopTest
from .top_blind import MODE_DECISION, adapt_state, blind_acquire
from .top_recovery import (CAUSE_COUNT_SHIFT, CAUSE_STATE_SHIFT, IRQ_DELAY, IRQ_RESTARTS, RecoveryMonitor,
                           check_resume, state_name)
from .trace import pilot_trajectory

SEED_DESKEW_I = 5101
SEED_DESKEW_Q = 5102
SEED_PULL_UP = 5201
SEED_PULL_DOWN = 5202
SEED_FO_EDGE_UP = 5301
SEED_FO_EDGE_DOWN = 5302
SEED_FO_SIGN = 5303
SEED_FO_RAMP = 5304
SEED_SWAP = 5401
SEED_QUARTER = 5501
SEED_TR_SLIP = 5601
SEED_TR_BEYOND = 5602
SEED_RANGE_UP = 5203
SEED_RANGE_DOWN = 5204
SEED_LOS_ZERO = 5701
SEED_LOS_VALID = 5702
SEED_SATURATE = 5703

QUIET = dict(cd_ps_nm=300.0, dgd=0.1, jones_theta=0.3)
CLIPPED_SKEW = 16

# sender clock past the +400 ppm rail of the synthesizer word for the interpolator slip, and back inside it
FORCED_PPM = 430.0
RETURN_PPM = 390.0
# sender clock 100 ppm past the rail of the word, where a slip falls every 39 timing blocks, and
# the clock inside the pull range where the case locks before and after
BEYOND_PPM = 500.0
INSIDE_PPM = 190.0
BEYOND_FRAMES = 4
# timeout of the acquisition states after the return inside the range, in superframes, because
# the word can stay at its rail and keep the sequencer in CPR far longer than the reset timeouts
# of 1,024 superframes allow for a test
RECOVERY_TIMEOUT_FRAMES = 4

# carrier offset ramp through zero while locked, in Rs and superframes
RAMP_FROM = 0.05
RAMP_TO = -0.05
RAMP_FRAMES = 4

# implementation loss allowed against the channel SNR by the accuracy target, in dB
CHANNEL_LOSS_DB = 1.2

# timing loop figures of the zm_tr specification at P = 8: word-path words M, the pull-in
# bounds in timing blocks, and the offset the recentering reaches
TR_WORD_PATH = 3
TR_WORD_BLOCKS = 400
TR_WORD_PPM = 5.0
TR_OFFSET_BLOCKS = 800
TR_OFFSET_LIMIT = 1.0
TR_RECENTRE_BLOCKS = 820
TR_RECENTRE_LIMIT = 0.2
TIMING_HOLD_FRAMES = 10

# LLRs leave from the entry to LOCKED, which can fall anywhere in a
# superframe, so the first whole output superframe can end up to two
# superframes and the chain latency after lock.
WHOLE_FRAME_RUN = 2.2

# acquisition target of the requirements, in superframes
LOCK_BOUND = 4

# output SNR below the channel allowed once the adaptation runs, as in the blind cases
BLIND_SNR_MARGIN = 1.5

REGS = regs.load()


def skew_word(xi, xq, yi, yq):
    return xi | (xq << 8) | (yi << 16) | (yq << 24)


class Directed(TopTest):
    CLOCKS = 12 * 2048 * 3
    FORMAT = framing.QPSK

    async def lock_and_check(self, frames=LOCK_BOUND, run=WHOLE_FRAME_RUN, max_ber=1e-4):
        bench = self.bench
        await bench.acquire(frames=frames)
        await bench.run_frames(run)
        return bench.check_decoder(min_frames=1, max_ber=max_ber)


@pyuvm.test()
class DeskewIOnLanes(Directed):
    """XI and YI arrive 16 samples late; XQ and YQ are delayed 16 in ingress, XI and YI 0."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, skew=(16.0, 0.0, 16.0, 0.0), **QUIET)
    SEED = SEED_DESKEW_I
    PROBE_UNITS = ("ingress",)

    async def body(self):
        await self.bench.apb.write_ok(regs.REG_ING_SKEW, skew_word(0, CLIPPED_SKEW, 0, CLIPPED_SKEW))
        await self.lock_and_check()
        self.bench.check_boundaries()


@pyuvm.test()
class DeskewQOnLanes(Directed):
    """XQ and YQ arrive 16 samples late; XI and YI are delayed 16 in ingress."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, skew=(0.0, 16.0, 0.0, 16.0), **QUIET)
    SEED = SEED_DESKEW_Q
    PROBE_UNITS = ("ingress",)

    async def body(self):
        await self.bench.apb.write_ok(regs.REG_ING_SKEW, skew_word(CLIPPED_SKEW, 0, CLIPPED_SKEW, 0))
        await self.lock_and_check()
        self.bench.check_boundaries()


class PullIn(Directed):
    """The sender clock is off by PPM; the timing loop pulls the synthesizer to it without a slip."""

    PPM = 0.0
    BLOCKS = 400
    CLOCKS = 16 * 2048 * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        start = bench.adc.beats
        await bench.acquire(frames=6)
        block_beats = 256 // bench.p
        while bench.adc.beats < start + self.BLOCKS * block_beats:
            await ClockCycles(bench.dut.clk, 1024)
        synth_ppm = bench.synth.ppm()
        word = await bench.apb.read_ok(regs.REG_TR_FREQ)
        slips = await bench.apb.read_ok(regs.REG_TR_SLIPS)
        bench.log(f"after {self.BLOCKS} blocks: synthesizer at {synth_ppm:+.1f} ppm (TR_FREQ 0x{word:08x}), "
                  f"sender {self.PPM:+.1f} ppm, {slips & 0xFFFF} slips")
        assert abs(synth_ppm - self.PPM) < 5.0, f"synthesizer at {synth_ppm:.1f} ppm, sender {self.PPM} ppm"
        assert slips & 0xFFFF == 0, "slip during pull-in"
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=1, max_ber=1e-4)


class TimingRangeEdge(Directed):
    """The sender clock sits exactly at the edge of the synthesizer range; lock, then hold for ten superframes.

    Every quarter superframe the case reads the sequencer state, the slip
    count, the synthesizer word and the interpolator offset in use. It
    requires no restart and no slip, the word within 5 ppm of the sender
    from block 400 on, the offset within one sample from block 800 on, and
    the offset within 0.2 samples of the word-path compensation from block
    820 on, which is where the recentering leaves it.
    """

    PPM = 0.0
    CLOCKS = 18 * 2048 * 3
    PROBE_UNITS = ("tr",)

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await bench.acquire(frames=6)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        slips = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
        started = min(c for c, s in monitor.changes if s == REGS["ZM_SEQ_CMA"])
        locked = bench.decoder.clock
        block_clocks = 256 // bench.p
        assert slips == 0, f"{slips} slips during the pull-in"

        # hold for ten superframes, reading the loop every quarter superframe
        worst = {"word": 0.0, "offset": 0.0, "recentre": 0.0}
        while bench.decoder.clock < locked + TIMING_HOLD_FRAMES * bench.beats_per_frame:
            await bench.run_frames(0.25)
            value, state = await bench.status()
            cause = await bench.apb.read_ok(regs.REG_CAUSE)
            count = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
            status = await bench.apb.read_ok(REGS["ZM_REG_TR_STATUS"])
            word = signed_word(await bench.apb.read_ok(regs.REG_TR_FREQ), 17)
            block = (bench.decoder.clock - started) // block_clocks
            offset = signed_word(status >> 8, 5) + (status & 0xFF) / 256.0
            compensation = -TR_WORD_PATH * ((word * 13422) >> 16) / 65536.0
            word_ppm = word * 200.0 / 32768.0
            bench.log(f"block {block}: state {state_name(state)}, word {word} ({word_ppm:+.2f} ppm), offset "
                      f"{offset:+.3f} samples, compensation {compensation:+.3f}, slips {count}, "
                      f"TR_STATUS 0x{status:08x}, CAUSE 0x{cause:08x}")
            assert cause == before, f"restart while held: CAUSE 0x{before:08x}, then 0x{cause:08x}"
            assert value & regs.STATUS_LOCKED, f"lock lost in block {block}"
            assert count == slips and not status >> 18 & 1, f"slip in block {block}"
            if block >= TR_WORD_BLOCKS:
                worst["word"] = max(worst["word"], abs(word_ppm - self.PPM))
            if block >= TR_OFFSET_BLOCKS:
                worst["offset"] = max(worst["offset"], abs(offset))
            if block >= TR_RECENTRE_BLOCKS:
                worst["recentre"] = max(worst["recentre"], abs(offset - compensation))
        path = [(c - locked, state_name(s)) for c, s in monitor.changes if c >= locked]
        bench.log(f"held {TIMING_HOLD_FRAMES} superframes after lock, states since {path}, largest departures "
                  f"{worst['word']:.2f} ppm, offset {worst['offset']:.3f}, from the compensation "
                  f"{worst['recentre']:.3f} samples")
        assert not path, f"state changes while held: {path}"
        bench.check_decoder(min_frames=TIMING_HOLD_FRAMES - 1, max_ber=1e-4)
        bench.check_boundaries()
        assert worst["word"] <= TR_WORD_PPM, f"word {worst['word']:.2f} ppm from the sender after block 400"
        assert worst["offset"] <= TR_OFFSET_LIMIT, f"offset {worst['offset']:.3f} samples after block 800"
        assert worst["recentre"] <= TR_RECENTRE_LIMIT, \
            f"offset {worst['recentre']:.3f} samples from the compensation after block 820, not recentred"


def signed_word(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@pyuvm.test()
class TimingRangeEdgeUp(TimingRangeEdge):
    PPM = 200.0
    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=200.0, **QUIET)
    SEED = SEED_RANGE_UP


@pyuvm.test()
class TimingRangeEdgeDown(TimingRangeEdge):
    PPM = -200.0
    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=-200.0, **QUIET)
    SEED = SEED_RANGE_DOWN


@pyuvm.test()
class TimingBeyondRange(Directed):
    """Locked at +190 ppm, the sender clock jumps 100 ppm past the rail of the synthesizer word and later back.

    The jump first costs the pilots (EVM) or a slip in LOCKED. Past the rail
    the interpolator offset walks to the edge of its elastic range and then
    slips every 39 blocks. Each loss restarts the sequencer with a cause
    from the recovery table and its interrupt, and the sequencer tries again
    without a host write. The acquisition states time out after four
    superframes here, and after the return the sequencer must lock again
    within that timeout and the acquisition bound.
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=INSIDE_PPM, **QUIET)
    SEED = SEED_TR_BEYOND
    CLOCKS = 20 * 2048 * 3
    PROBE = False
    RELOCK_FRAMES = RECOVERY_TIMEOUT_FRAMES + LOCK_BOUND

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_RESTARTS)
        timeout = RECOVERY_TIMEOUT_FRAMES * bench.beats_per_frame // 256
        for name in ("FRAME", "FOE", "CPR", "RDE", "DD"):
            await bench.apb.write_ok(REGS[f"ZM_REG_SEQ_TO_{name}"], timeout)
        bench.log(f"acquisition state timeouts set to {timeout} x 256 clocks")
        await bench.acquire(frames=6)
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, (1 << REGS["ZM_IRQ_W"]) - 1)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        slips_before = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF

        # move the sender beyond the range and read every restart and slip
        bench.adc.flush()
        bench.cfg.clock_ppm = BEYOND_PPM
        since = bench.decoder.clock
        block_clocks = 256 // bench.p
        bench.log(f"sender clock moved to {BEYOND_PPM} ppm at clock {since}, CAUSE 0x{before:08x}")
        count = before >> CAUSE_COUNT_SHIFT
        slips = slips_before
        restarts = []
        while bench.decoder.clock < since + BEYOND_FRAMES * bench.beats_per_frame:
            await bench.clocks(128)
            cause = await bench.apb.read_ok(regs.REG_CAUSE)
            now = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
            block = (bench.decoder.clock - since) // block_clocks
            if now != slips:
                status = await bench.apb.read_ok(REGS["ZM_REG_TR_STATUS"])
                bench.log(f"block {block}: {now - slips_before} timing slips, TR_STATUS 0x{status:08x}")
                slips = now
            if cause >> CAUSE_COUNT_SHIFT != count:
                new = (cause >> CAUSE_COUNT_SHIFT) - count
                count = cause >> CAUSE_COUNT_SHIFT
                left = (cause >> CAUSE_STATE_SHIFT) & 0xF
                restarts.append((block, new, cause & regs.CAUSE_CODE_MASK, left))
                bench.log(f"block {block}: {new} restart, cause {cause & regs.CAUSE_CODE_MASK} from {state_name(left)}")
        slips -= slips_before
        pending = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        path = [((c - since) // block_clocks, state_name(s)) for c, s in monitor.changes if c >= since]
        blocks = (bench.decoder.clock - since) // block_clocks
        bench.log(f"{slips} timing slips and {len(restarts)} restarts in {blocks} blocks beyond the range, "
                  f"IRQ_STATUS 0x{pending:08x}, irq {int(bench.dut.irq.value)}")
        bench.log(f"states beyond the range (block, state): {path}")

        # the jump costs the pilots or a slip in LOCKED first, a slip past the rail restarts the
        # sequencer later, and the sequencer tries again after every restart
        assert restarts, "no restart beyond the range"
        _, _, code, left = restarts[0]
        assert code in (REGS["ZM_CAUSE_SLIP"], REGS["ZM_CAUSE_EVM"]) and left == regs.SEQ_LOCKED, \
            f"first restart cause {code} from {state_name(left)}, expected SLIP or EVM from LOCKED"
        assert any(code == REGS["ZM_CAUSE_SLIP"] for _, _, code, _ in restarts), \
            f"no restart with cause SLIP beyond the range: {restarts}"
        assert all(new == 1 for _, new, _, _ in restarts), "two restarts between reads of CAUSE"
        allowed = {REGS[f"ZM_CAUSE_{name}"] for name in ("SLIP", "FRAME", "EVM", "TIMEOUT")}
        assert all(code in allowed for _, _, code, _ in restarts), f"restart causes {restarts}"
        assert pending & (1 << REGS["ZM_IRQ_SLIP"]) and int(bench.dut.irq.value), "no SLIP interrupt"
        assert slips >= 1, "the interpolator offset never slipped beyond the range"
        frames = [k for k, (_, s) in enumerate(path) if s == "FRAME"]
        stuck = [path[k] for k in frames[:-1] if path[k + 1][1] in ("FRAME", "WAIT", "IDLE")]
        assert frames and not stuck and (len(frames) > 1 or path[-1][1] != "FRAME"), \
            f"the sequencer did not try again after a restart: {path}"

        # back inside the range, lock again without a host write, printing the timing loop
        bench.adc.flush()
        bench.cfg.clock_ppm = INSIDE_PPM
        bench.decoder.reset()
        back = bench.decoder.clock
        bench.log(f"sender clock moved back to {INSIDE_PPM} ppm")
        locked = False
        while not locked and bench.decoder.clock < back + self.RELOCK_FRAMES * bench.beats_per_frame:
            await bench.run_frames(0.25)
            value, state = await bench.status()
            locked = bool(value & regs.STATUS_LOCKED)
            status = await bench.apb.read_ok(REGS["ZM_REG_TR_STATUS"])
            word = signed_word(await bench.apb.read_ok(regs.REG_TR_FREQ), 17)
            slips = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
            bench.log(f"{(bench.decoder.clock - back) / bench.beats_per_frame:.2f} superframes after the return: "
                      f"state {state_name(state)}, word {word * 200.0 / 32768.0:+.1f} ppm, TR_STATUS 0x{status:08x}, "
                      f"{slips - slips_before} timing slips")
        path = [((c - back) // block_clocks, state_name(s)) for c, s in monitor.changes if c >= back]
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"states after the return (block, state): {path}, CAUSE 0x{cause:08x}")
        assert locked, f"no lock within {self.RELOCK_FRAMES} superframes of the return inside the range"
        await bench.run_frames(WHOLE_FRAME_RUN)
        bench.check_decoder(min_frames=1, max_ber=1e-4)


@pyuvm.test()
class PullInUp(PullIn):
    PPM = 200.0
    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=200.0, **QUIET)
    SEED = SEED_PULL_UP


@pyuvm.test()
class PullInDown(PullIn):
    PPM = -200.0
    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=-200.0, **QUIET)
    SEED = SEED_PULL_DOWN


class FrequencyEdge(Directed):
    """Lock at a carrier offset near the edge of the coarse estimator, printing the loops while locked."""

    PROBE_UNITS = ("foe", "cpr")

    async def acquire(self):
        await self.bench.acquire(frames=LOCK_BOUND)

    async def body(self):
        bench = self.bench
        await self.acquire()

        # print the synthesizer, the frequency readout and the pilot EVM until a whole superframe has left
        target = bench.adc.beats + int(WHOLE_FRAME_RUN * bench.beats_per_frame)
        while bench.adc.beats < target:
            await bench.run_frames(0.25)
            value, state = await bench.status()
            cause = await bench.apb.read_ok(regs.REG_CAUSE)
            mon = await bench.apb.read_ok(REGS["ZM_REG_MON_STATUS"])
            evm = await bench.apb.read_ok(REGS["ZM_REG_MON_EVM"])
            foe = await bench.apb.read_ok(REGS["ZM_REG_FOE_FREQ"])
            bench.log(f"state {state}, synthesizer {bench.synth.ppm():+.1f} ppm, FOE_FREQ 0x{foe:08x}, "
                      f"MON_STATUS 0x{mon:08x}, MON_EVM 0x{evm:08x}, CAUSE 0x{cause:08x}")

        # print the pilots at the foe and cpr outputs, then compare every boundary with its model
        for prefix in ("fo", "cp"):
            pilot_trajectory(bench, prefix)
        bench.check_boundaries()
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        await self.final_checks()

    async def final_checks(self):
        pass


@pyuvm.test()
class FrequencyEdgeUp(FrequencyEdge):
    """Carrier offset of +0.24 Rs, near the edge of the coarse estimator."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=0.24, **QUIET)
    SEED = SEED_FO_EDGE_UP


@pyuvm.test()
class FrequencyEdgeDown(FrequencyEdge):
    """Carrier offset of -0.24 Rs."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=-0.24, **QUIET)
    SEED = SEED_FO_EDGE_DOWN


def two_sided_taps(cfg, p, ntaps, cd_gain, parity=0, half_span=32):
    """Tap window words of one MMSE equalizer for the channel at +f and at -f Rs.

    Taps computed for one sign pass only the band that the offset moved the
    signal to. Taken at +0.24 Rs they leave 2.3 dB SINR once the offset
    turns to -0.24 Rs, and the set over both signs leaves 18.0 dB at either.
    """
    centre = (ntaps - 1) // 2
    nsym = ntaps + 2 * half_span
    k0 = nsym // 2
    noise = 2.0 / 10.0 ** (cfg.snr_db / 10.0)
    gram = np.zeros((2 * ntaps, 2 * ntaps), dtype=complex)
    cross = np.zeros((2, 2 * ntaps), dtype=complex)

    # add the regressor rows of each sign into one normal equation
    for offset in (cfg.freq_offset, -cfg.freq_offset):
        response = coeffs.effective_response(dataclasses.replace(cfg, freq_offset=offset), p, half_span)
        rows = np.zeros((2 * ntaps, 2 * nsym), dtype=complex)
        for inp in range(2):
            for n in range(ntaps):
                for k in range(nsym):
                    m = 2 * k0 + centre + parity - n - 2 * k + half_span
                    if 0 <= m < response.shape[2]:
                        rows[inp * ntaps + n, [k, nsym + k]] = response[inp, :, m]
        gram += rows @ rows.conj().T + noise * np.eye(2 * ntaps)
        cross += rows[:, [k0, nsym + k0]].T

    # scale and pack as the single-channel tap set
    scale = 1024.0 / (regs.AGC_TARGET_RMS * np.sqrt(2.0) * cd_gain)
    words = {}
    for out in range(2):
        weights = np.linalg.solve(gram, cross[out]).conj()
        for col in range(2):
            re, im = coeffs.quantize(weights[col * ntaps:(col + 1) * ntaps] * scale, 16384, 16)
            for n, word in enumerate(coeffs.pack_iq(re, im, 16, 16)):
                words[(2 * out + col) * 32 + n] = word
    return words


async def acquire_two_sided(bench, frames):
    """Acquire as Bench.acquire does, with fixed taps that serve both signs of the offset."""
    await bench.check_id()
    await bench.park()
    active = (await bench.apb.read_ok(regs.REG_SH_CD_BANK + regs.ACTIVE_OFFSET)) & 1
    gain = await bench.load_cd_bank(1 - active)
    await bench.commit({regs.REG_SH_CD_BANK: 1 - active, regs.REG_SH_FORMAT: bench.fmt}, ahead=2)
    words = two_sided_taps(bench.cfg, bench.p, bench.ntaps, gain)
    for index, word in sorted(words.items()):
        await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * index, word)
    await bench.apb.write_ok(regs.WIN_TAP_BASE + 4 * regs.TAP_PUSH_INDEX, regs.TAP_PUSH_TAPS)
    bench.log(f"fixed taps for +/-{bench.cfg.freq_offset} Rs written and pushed ({len(words)} words)")
    await bench.enable(adapt=False)
    return await bench.wait_lock(frames)


@pyuvm.test()
class FrequencySignChange(Directed):
    """Lock at +0.24 Rs with fixed taps for either sign, then the offset turns to -0.24 Rs between
    superframes; the turn costs one restart with cause SLIP, and the receiver locks again without a host write.
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=0.24, **QUIET)
    SEED = SEED_FO_SIGN
    CLOCKS = 16 * 2048 * 3
    PROBE_UNITS = ("mimo", "sync", "foe", "cpr", "demap")

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await acquire_two_sided(bench, LOCK_BOUND)
        await bench.run_frames(WHOLE_FRAME_RUN)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        since = bench.decoder.clock

        # turn the offset from the next superframe the channel generates
        bench.cfg.freq_offset = -0.24
        change = len(bench.link.optical.frames)
        bench.log(f"offset changed to -0.24 Rs from sent superframe {change}, CAUSE 0x{before:08x}")
        await bench.run_frames(1)
        await bench.wait_lock(frames=LOCK_BOUND)
        first = len(bench.decoder.frames)
        await bench.run_frames(WHOLE_FRAME_RUN)

        # check the restarts, the frames after the relock and every replayed boundary
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        restarts = (cause >> CAUSE_COUNT_SHIFT) - (before >> CAUSE_COUNT_SHIFT)
        path = [(c - since, state_name(s)) for c, s in monitor.changes if c >= since]
        bench.log(f"after the sign change: CAUSE 0x{cause:08x}, {restarts} restarts, "
                  f"FOE_FREQ 0x{await bench.apb.read_ok(REGS['ZM_REG_FOE_FREQ']):08x}")
        bench.log(f"states after the sign change (clock offset, state): {path}")
        relock = [c for c, s in path if s == "LOCKED"]
        if path and relock:
            bench.log(f"LOCKED {(relock[-1] - path[0][0]) / bench.beats_per_frame:.2f} superframes after the restart")
        for prefix in ("fo", "cp"):
            pilot_trajectory(bench, prefix)
        assert restarts == 1, f"{restarts} restarts after the sign change, expected one"
        assert cause & regs.CAUSE_CODE_MASK == REGS["ZM_CAUSE_SLIP"], f"restart cause 0x{cause:08x}, expected SLIP"
        check_frames_from(bench, first, change, max_ber=1e-4)
        bench.check_boundaries()


@pyuvm.test()
class FrequencyRampThroughZero(Directed):
    """Blind lock at +0.05 Rs, then the offset ramps through zero to -0.05 Rs over four superframes.

    The ramp is phase continuous. The fine loop and the training updates of
    zm_foe must follow it while locked, with no restart, no uncorrectable
    slip and no bit error beyond the white-noise count.
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=RAMP_FROM, **QUIET)
    SEED = SEED_FO_RAMP
    CLOCKS = 16 * 2048 * 3
    PROBE_UNITS = ("foe", "cpr")
    RAMP_FRAMES = RAMP_FRAMES

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await blind_acquire(bench, frames=LOCK_BOUND)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        cpr_before = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        slips_before = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
        since = bench.decoder.clock

        # ramp from the first superframe that the channel has not generated yet
        first = len(bench.link.optical.frames)
        last = first + self.RAMP_FRAMES
        bench.cfg.freq_ramp = (first * framing.SF_LEN, last * framing.SF_LEN, RAMP_TO)
        bench.log(f"offset ramps from {RAMP_FROM} to {RAMP_TO} Rs over sent superframes {first} to {last - 1}")

        # run until the first superframe after the ramp has passed the chain, printing the foe word
        while len(bench.link.optical.frames) < last + 2:
            await bench.run_frames(0.25)
            value, state = await bench.status()
            foe = signed_word(await bench.apb.read_ok(REGS["ZM_REG_FOE_FREQ"]), 32) / 2.0**24
            bench.log(f"state {state_name(state)}, FOE_FREQ {foe:+.5f} Rs, fo_lock {value >> 10 & 1}")
        await bench.run_frames(0.1)

        # no restart, no uncorrectable slip, no timing slip
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        cpr_after = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        slips = ((await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF) - slips_before
        corrected = ((cpr_after >> REGS["ZM_CPR_ST_SLIPS"]) - (cpr_before >> REGS["ZM_CPR_ST_SLIPS"])) & 0xFF
        uncorrectable = ((cpr_after >> REGS["ZM_CPR_ST_UNCORR"]) - (cpr_before >> REGS["ZM_CPR_ST_UNCORR"])) & 0xFF
        path = [(c - since, state_name(s)) for c, s in monitor.changes if c >= since]
        bench.log(f"after the ramp: CAUSE 0x{before:08x} -> 0x{cause:08x}, {corrected} corrected and "
                  f"{uncorrectable} uncorrectable cpr slips, {slips} timing slips, states {path}")
        value, _ = await bench.status()
        assert cause == before and not path, f"restart during the ramp: CAUSE 0x{cause:08x}, states {path}"
        assert uncorrectable == 0, f"{uncorrectable} uncorrectable slips during the ramp"
        assert slips == 0, f"{slips} timing slips during the ramp"
        assert value & (1 << REGS["ZM_STATUS_FO_LOCK"]), "fo_lock low at -0.05 Rs"

        # every superframe of the ramp and the one after it leaves whole, within the white-noise count
        bench.check_decoder(min_frames=self.RAMP_FRAMES + 1)
        bits = framing.DATA_POS.size * framing.bits_per_symbol(bench.fmt)
        snr = [bench.cfg.snr_db - CHANNEL_LOSS_DB] * 2
        limit = channel.error_bound(bench.fmt, snr, bits)
        received = {}
        for k, f in enumerate(bench.decoder.frames):
            if f["beats"] == bench.beats_per_frame:
                sent, ber = bench.decoder.compare(bench.link.optical.frames, k)
                received[sent] = int(round(ber * 2 * bits))
        bench.log(f"bit errors by sent superframe {received}, white-noise limit {limit} a superframe")
        assert set(range(first, last + 1)) <= set(received), "a superframe of the ramp did not leave whole"
        assert all(errors <= limit for errors in received.values()), "bit errors above the white-noise count"
        await check_decision_directed(bench)
        for prefix in ("fo", "cp"):
            pilot_trajectory(bench, prefix)
        bench.check_boundaries()


async def check_decision_directed(bench):
    """The adaptation has reached decision-directed updates, and the output SNR is near the channel's."""
    state = await adapt_state(bench)
    assert state["mode"] == MODE_DECISION, f"FIR error mode {state['mode']}, not decision directed"
    snr = bench.output_snr()
    bench.log(f"output SNR X/Y {snr} dB, channel {bench.cfg.snr_db} dB")
    assert snr is not None, "no whole superframe at the cpr output"
    assert np.all(snr >= bench.cfg.snr_db - BLIND_SNR_MARGIN), \
        f"output SNR more than {BLIND_SNR_MARGIN} dB below the channel"


def check_frames_from(bench, first, sent_first, max_ber):
    """Every whole output superframe from index first on matches a sent superframe from sent_first on."""
    whole = [k for k in range(first, len(bench.decoder.frames))
             if bench.decoder.frames[k]["beats"] == bench.beats_per_frame]
    assert whole, f"no whole output superframe from output superframe {first} on"
    for k in whole:
        sent, ber = bench.decoder.compare(bench.link.optical.frames, k)
        bench.log(f"output superframe {k}: matches sent superframe {sent}, BER {ber:.2e}")
        assert sent is not None and sent >= sent_first, f"output superframe {k} matches sent superframe {sent}"
        assert ber <= max_ber, f"output superframe {k}: BER {ber:.2e} above {max_ber:.2e}"


@pyuvm.test()
class FrequencyEdgeUpBlind(FrequencyEdge):
    """Carrier offset of +0.24 Rs acquired blind, so that the adaptation takes up the interpolator's attenuation."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=0.24, **QUIET)
    SEED = SEED_FO_EDGE_UP

    async def acquire(self):
        await blind_acquire(self.bench, frames=LOCK_BOUND)
        self.cause = await self.bench.apb.read_ok(regs.REG_CAUSE)

    async def final_checks(self):
        cause = await self.bench.apb.read_ok(regs.REG_CAUSE)
        assert cause == self.cause, f"restart after lock: CAUSE 0x{self.cause:08x}, then 0x{cause:08x}"
        await check_decision_directed(self.bench)


@pyuvm.test()
class FrequencySignChangeBlind(Directed):
    """Blind lock at +0.24 Rs, then the offset turns to -0.24 Rs between superframes and the receiver locks again."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, freq_offset=0.24, **QUIET)
    SEED = SEED_FO_SIGN
    CLOCKS = 16 * 2048 * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await blind_acquire(bench, frames=LOCK_BOUND)
        await bench.run_frames(WHOLE_FRAME_RUN)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        await check_decision_directed(bench)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        since = bench.decoder.clock

        # turn the offset from the next superframe the channel generates
        bench.cfg.freq_offset = -0.24
        change = len(bench.link.optical.frames)
        bench.log(f"offset changed to -0.24 Rs from sent superframe {change}, CAUSE 0x{before:08x}")
        await bench.run_frames(1)
        await bench.wait_lock(frames=LOCK_BOUND)
        first = len(bench.decoder.frames)
        await bench.run_frames(WHOLE_FRAME_RUN)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        restarts = (cause >> CAUSE_COUNT_SHIFT) - (before >> CAUSE_COUNT_SHIFT)
        bench.log(f"after the sign change: CAUSE 0x{cause:08x}, {restarts} restarts, "
                  f"FOE_FREQ 0x{await bench.apb.read_ok(REGS['ZM_REG_FOE_FREQ']):08x}")
        path = [(c - since, state_name(s)) for c, s in monitor.changes if c >= since]
        bench.log(f"states after the sign change (clock offset, state): {path}")
        check_frames_from(bench, first, change, max_ber=1e-4)
        await check_decision_directed(bench)


@pyuvm.test()
class SwappedPolarization(Directed):
    """Swapped polarizations with taps for the unswapped channel: sync exchanges the rows and the link locks."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, cd_ps_nm=300.0, jones_theta=np.pi / 2, freq_offset=0.08)
    SEED = SEED_SWAP
    PROBE_UNITS = ("mimo", "adapt", "sync", "foe")

    async def body(self):
        bench = self.bench
        unswapped = channel.ChannelConfig(**{**bench.cfg.__dict__, "jones_theta": 0.0})
        await bench.acquire(frames=4, tap_cfg=unswapped)
        await bench.run_frames(2.2)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        bench.check_boundaries()


# Cycle slips at symbol 16,330 and next to the pilots of four blocks of the
# next superframe. A step of 50 degrees makes the phase search take the
# neighbouring branch, which is a quarter-turn slip with a candidate at the
# step, as in the cpr unit test. A step of exactly 90 degrees would be
# invisible to the search, and cpr would then correct every symbol since the
# last reference, including those before the step.
# Two slips that cancel between two used pilots give no reference error,
# so no two steps share a pilot interval, the one across a training included.
SLIP_STEPS = (
    (6 * framing.SF_LEN + 16330, 50.0),
    (7 * framing.SF_LEN + framing.TRN_LEN + 4 * framing.BLK_LEN, -50.0),
    (7 * framing.SF_LEN + framing.TRN_LEN + 2 * framing.BLK_LEN - 1, 50.0),
    (7 * framing.SF_LEN + framing.TRN_LEN + 100 * framing.BLK_LEN + 1, -50.0),
    (7 * framing.SF_LEN + framing.TRN_LEN + 254 * framing.BLK_LEN + 32, 50.0),
)
# symbols each side of a step whose errors are not counted, as in the cpr unit test
STEP_MARGIN = 6


@pyuvm.test()
class QuarterTurnSlips(Directed):
    """Cycle slips at symbol 16,330 and at block boundaries; cpr corrects and counts each one."""

    SEED = SEED_QUARTER
    CLOCKS = 14 * 2048 * 3
    PROBE_UNITS = ("cpr", "demap")
    CHANNEL = channel.ChannelConfig(
        snr_db=20.0,
        phase_steps=tuple((symbol, np.deg2rad(degrees)) for symbol, degrees in SLIP_STEPS),
        **QUIET,
    )

    def wrong_symbols(self, index, sent):
        """Symbols of an output superframe decided wrongly, away from the steps."""
        bench = self.bench
        nbits = framing.bits_per_symbol(bench.decoder.frames[index]["format"])
        hard = (bench.decoder.frame_llrs(index)[:, :, :nbits] < 0).astype(np.uint8)
        wrong = np.any(hard != bench.link.optical.frames[sent].bits[:, :, :nbits], axis=2)
        wrong[:, framing.REF_POS] = False
        for symbol, _ in SLIP_STEPS:
            local = symbol - sent * framing.SF_LEN
            wrong[:, max(local - STEP_MARGIN, 0):max(local + STEP_MARGIN + 1, 0)] = False
        return np.flatnonzero(np.any(wrong, axis=0))

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=LOCK_BOUND)
        before = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        restarts = (await bench.apb.read_ok(regs.REG_CAUSE)) >> REGS["ZM_CAUSE_COUNT"]

        # run until sent superframe 9 has passed the chain, so that 6 to 9 can leave whole
        while len(bench.link.optical.frames) < 11:
            await bench.run_frames(0.5)
        await bench.run_frames(0.1)
        bench.check_decoder(min_frames=4)
        received = {}
        for k, f in enumerate(bench.decoder.frames):
            if f["beats"] == bench.beats_per_frame:
                sent = bench.decoder.compare(bench.link.optical.frames, k)[0]
                received[sent] = self.wrong_symbols(k, sent)
        bench.log(f"sent superframes received whole: {sorted(received)}")
        assert {6, 7} <= set(received), "the superframes with the steps did not all leave while locked"
        value, _ = await bench.status()
        assert value & regs.STATUS_LOCKED, "lock lost at a cycle slip"

        # check that every step was counted as a corrected slip, on one polarization or both
        after = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        slips = ((after >> REGS["ZM_CPR_ST_SLIPS"]) - (before >> REGS["ZM_CPR_ST_SLIPS"])) & 0xFF
        uncorrectable = ((after >> REGS["ZM_CPR_ST_UNCORR"]) - (before >> REGS["ZM_CPR_ST_UNCORR"])) & 0xFF
        restarted = ((await bench.apb.read_ok(regs.REG_CAUSE)) >> REGS["ZM_CAUSE_COUNT"]) - restarts
        steps = len(SLIP_STEPS)
        bench.log(f"CPR_STATUS 0x{before:08x} -> 0x{after:08x}: {slips} corrected slips, {uncorrectable} "
                  f"uncorrectable, {restarted} restarts, for {steps} steps")
        assert uncorrectable == 0 and restarted == 0, "a slip was not corrected"
        # a step turns into a slip on a polarization unless the search passes through an in-between phase
        assert steps <= slips <= 2 * steps, f"{slips} corrected slips counted for {steps} steps on two polarizations"

        # check every symbol away from the steps, before and after them
        for sent, wrong in sorted(received.items()):
            bench.log(f"sent superframe {sent}: {wrong.size} wrong symbols more than {STEP_MARGIN} from a step"
                      + (f", first at {wrong[:8].tolist()}" if wrong.size else ""))
        bench.check_boundaries()
        assert not any(wrong.size for wrong in received.values()), "wrong symbols away from the steps"


@pyuvm.test()
class InterpolatorSlipOnBlockBoundary(Directed):
    """A sender clock 30 ppm past the rail of the synthesizer word walks the interpolator offset to the edge of its
    elastic range while the timing loop holds the phase. The slip that follows lands on the first beat of a
    timing block, is counted, flagged and tagged, restarts the sequencer at FRAME with cause SLIP before
    cpr sees a reference, and the receiver locks again without a host write.
    """

    CHANNEL = channel.ChannelConfig(snr_db=20.0, clock_ppm=FORCED_PPM, **QUIET)
    SEED = SEED_TR_SLIP
    CLOCKS = 16 * 2048 * 3
    PROBE_UNITS = ("tr", "mimo", "sync", "demap")

    async def body(self):
        bench = self.bench
        await bench.acquire(frames=LOCK_BOUND)
        slips_before = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
        cpr_before = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        restarts = (await bench.apb.read_ok(regs.REG_CAUSE)) >> REGS["ZM_CAUSE_COUNT"]
        assert slips_before == 0, f"{slips_before} slips before lock"

        # wait for the offset to reach the edge of the elastic range
        slips = slips_before
        for _ in range(48):
            await bench.run_frames(0.25)
            slips = (await bench.apb.read_ok(regs.REG_TR_SLIPS)) & 0xFFFF
            if slips != slips_before:
                break
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        cpr_after = await bench.apb.read_ok(REGS["ZM_REG_CPR_STATUS"])
        bench.log(f"slip counter {slips_before} -> {slips}, cause 0x{cause:08x}, "
                  f"CPR_STATUS 0x{cpr_before:08x} -> 0x{cpr_after:08x}")
        assert slips == slips_before + 1, f"slip counter {slips_before} -> {slips}, expected one slip"
        assert cause >> REGS["ZM_CAUSE_COUNT"] == restarts + 1, "not exactly one restart at the slip"
        assert cause & regs.CAUSE_CODE_MASK == REGS["ZM_CAUSE_SLIP"], "restart cause is not SLIP"
        left = (cause >> REGS["ZM_CAUSE_STATE"]) & ((1 << regs.SEQ_W) - 1)
        assert left == regs.SEQ_LOCKED, f"the slip restarted from state {left}, not LOCKED"
        uncorrectable = ((cpr_after >> REGS["ZM_CPR_ST_UNCORR"]) - (cpr_before >> REGS["ZM_CPR_ST_UNCORR"])) & 0xFF
        assert uncorrectable == 0, "cpr flagged an uncorrectable slip before the restart"

        # check the flag at the tr output and the tag at the mimo output
        flagged = [rec["tr_sb"] for rec in bench.probe.records if rec.get("tr_valid") and (rec.get("tr_sb", 0) >> 1) & 1]
        tagged = [rec["mi_tag"] for rec in bench.probe.records if rec.get("mi_valid") and (rec.get("mi_tag", 0) >> 1) & 1]
        assert len(flagged) == 1, f"{len(flagged)} beats flagged with a slip at the tr output"
        assert len(tagged) == 1, f"{len(tagged)} beats tagged with a slip at the mimo output"
        bench.log("one beat flagged with the slip at the tr output and one tagged at the mimo output")

        # bring the clock back inside the range and relock without a host write
        bench.adc.flush()
        bench.cfg.clock_ppm = RETURN_PPM
        bench.log(f"sender clock moved to {RETURN_PPM} ppm")
        bench.decoder.reset()
        await bench.wait_lock(frames=LOCK_BOUND)
        await bench.run_frames(WHOLE_FRAME_RUN)
        bench.check_decoder(min_frames=1, max_ber=1e-4)
        bench.check_boundaries()


class LossOfSignal(Directed):
    """Locked traffic, then an impairment for HOLD clocks, then recovery without a host write.

    The loss must be the first restart: the sequencer goes from LOCKED to
    WAIT with its cause and the LOS interrupt, and stays there while the
    impairment lasts. Once the input returns, the sequencer must lock again
    within the acquisition bound, and the LLR stream must resume with
    llr_sof on symbol 0 of a sent superframe.
    """

    HOLD = 3000
    PROBE_UNITS = ("demap",)
    CAUSE = REGS["ZM_CAUSE_LOS"]
    STATUS_BIT = REGS["ZM_STATUS_LOS"]

    def impair(self, on):
        raise NotImplementedError

    async def body(self):
        bench = self.bench
        dut = bench.dut
        los_irq = 1 << REGS["ZM_IRQ_LOS"]
        monitor = RecoveryMonitor(dut, bench.decoder)
        bench.adc.monitors.append(monitor)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, los_irq)
        await self.lock_and_check()
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, (1 << REGS["ZM_IRQ_W"]) - 1)
        before = await bench.apb.read_ok(regs.REG_CAUSE)
        lead = await bench.apb.read_ok(regs.REG_COMMIT_LEAD)
        bench.log(f"COMMIT_LEAD {lead & 0x1FF} beats from the ADC port to the sync output")
        assert not int(dut.irq.value), "irq high before the loss"

        # impair the input and check that the loss is the first restart
        self.impair(True)
        start = bench.decoder.clock
        bench.log(f"input impaired for {self.HOLD} clocks from clock {start}")
        await ClockCycles(dut.clk, self.HOLD)
        value, state = await bench.status()
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        pending = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"impaired: status 0x{value:08x}, cause 0x{cause:08x}, IRQ_STATUS 0x{pending:08x}, irq {int(dut.irq.value)}")
        code = cause & regs.CAUSE_CODE_MASK
        left = (cause >> REGS["ZM_CAUSE_STATE"]) & ((1 << regs.SEQ_W) - 1)
        count = cause >> REGS["ZM_CAUSE_COUNT"]
        path = [(c - start, state_name(s)) for c, s in monitor.changes if c >= start]
        bench.log(f"states since the impairment (clock offset, state): {path}")
        assert path and path[0][1] == "WAIT", f"first state after the impairment {path[:1]}, expected WAIT"
        restart = start + path[0][0]
        bench.log(f"restart {path[0][0]} clocks after the first impaired beat")
        assert len(path) == 1, "the sequencer left WAIT during the loss"
        assert not value & regs.STATUS_LOCKED, "still locked without signal"
        assert state == REGS["ZM_SEQ_WAIT"], f"sequencer in state {state}, expected WAIT"
        assert value & (1 << self.STATUS_BIT), f"STATUS bit {self.STATUS_BIT} not set during the loss"
        assert code == self.CAUSE, f"cause {code}, expected {self.CAUSE}"
        assert left == regs.SEQ_LOCKED, f"CAUSE.STATE {state_name(left)}, expected LOCKED"
        assert count == (before >> REGS["ZM_CAUSE_COUNT"]) + 1, "not exactly one restart for the loss"
        assert pending & los_irq, "LOS interrupt status not set"
        assert int(dut.irq.value), "irq low with the LOS interrupt enabled and set"
        rises = [c for c in monitor.irq_rises if c >= restart - IRQ_DELAY]
        assert rises and rises[0] - restart <= IRQ_DELAY, \
            f"irq rises at {rises[:1]}, expected within {IRQ_DELAY} clocks of the restart at {restart}"

        # restore the input and relock without a host write
        self.impair(False)
        bench.decoder.reset()
        back = bench.decoder.clock
        first = len(bench.decoder.frames)
        monitor.recording = True
        beats = await bench.wait_lock(frames=LOCK_BOUND)
        relock = max(c for c, s in monitor.changes if s == regs.SEQ_LOCKED)
        bench.log(f"relocked {beats / bench.beats_per_frame:.2f} superframes after the input returned "
                  f"(clock {relock - back} after it)")
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"cause after the relock 0x{cause:08x}, {(cause >> REGS['ZM_CAUSE_COUNT']) - count} further restarts")
        await bench.run_frames(WHOLE_FRAME_RUN)
        bench.check_decoder(min_frames=1, max_ber=1e-4)

        # the LLR stream resumes on the superframe grid, and the first output superframe starts on symbol 0
        check_resume(bench, monitor, relock)
        after = bench.decoder.frames[first:]
        assert after, "no llr_sof after the relock"
        assert after[0]["beats"] == bench.beats_per_frame, (
            f"first superframe after the relock has {after[0]['beats']} beats, expected {bench.beats_per_frame}")
        sent, ber = bench.decoder.compare(bench.link.optical.frames, first)
        bench.log(f"first output superframe after the relock is sent superframe {sent}, BER {ber:.2e}")
        assert sent is not None and ber <= 1e-4, "the first superframe after the relock does not start on symbol 0"
        bench.check_boundaries()


@pyuvm.test()
class LosAllZero(LossOfSignal):
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **QUIET)
    SEED = SEED_LOS_ZERO

    def impair(self, on):
        self.bench.adc.flush()
        self.bench.link.adc.mode = "zero" if on else "signal"


@pyuvm.test()
class LosValidLow(LossOfSignal):
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **QUIET)
    SEED = SEED_LOS_VALID
    HOLD = 3 * REGS["ZM_RST_MON_WATCHDOG"]
    CAUSE = REGS["ZM_CAUSE_WATCHDOG"]
    STATUS_BIT = REGS["ZM_STATUS_WATCHDOG"]

    def impair(self, on):
        self.bench.adc.hold_low = on


@pyuvm.test()
class SaturatedInput(LossOfSignal):
    CHANNEL = channel.ChannelConfig(snr_db=20.0, **QUIET)
    SEED = SEED_SATURATE

    def impair(self, on):
        self.bench.adc.flush()
        self.bench.link.adc.mode = "saturate" if on else "signal"
