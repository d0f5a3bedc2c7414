"""Restart causes and their limits: dead, weak and slipping inputs, corrupted trainings, the pilot EVM block and COMMIT strobes."""

import dataclasses

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from zmdv import channel, coeffs, float_rx, framing, regs
from zmdv.synth import SynthModel

from .bench import METRO, TopTest
from .top_blind import adapt_state, blind_acquire
from .top_recovery import (CAUSE_COUNT_SHIFT, CAUSE_FRAME, CAUSE_STATE_SHIFT, IRQ_DELAY, IRQ_FRAME_LOSS, IRQ_LOCKED,
                           IRQ_LOL, IRQ_RESTARTS, RecoveryMonitor, state_name)

SEED_DEAD_GAPS = 6301
SEED_WEAK = 6302
SEED_SLIP_MISS = 6303
SEED_COMMIT_STROBE = 6304
SEED_EVM_SHIFT = 6305
SEED_EVM_LOCK = 6306
SEED_CORRUPT_ONCE = 6304
SEED_CORRUPT_THRICE = 6305
# further channel seeds of the single corrupted training, fixed before any run
SEEDS_CORRUPT_ONCE = (6311, 6312)

QUIET = dict(cd_ps_nm=300.0, dgd=0.1, jones_theta=0.3)
LOCK_BOUND = 4

REGS = regs.load()
SEQ_WAIT = REGS["ZM_SEQ_WAIT"]
SEQ_FRAME = REGS["ZM_SEQ_FRAME"]
SEQ_FOE = REGS["ZM_SEQ_FOE"]
SEQ_CPR = REGS["ZM_SEQ_CPR"]
SEQ_DD = REGS["ZM_SEQ_DD"]
SEQ_LOCKED = REGS["ZM_SEQ_LOCKED"]
CAUSE_LOS = REGS["ZM_CAUSE_LOS"]
CAUSE_SLIP = REGS["ZM_CAUSE_SLIP"]
CAUSE_EVM = REGS["ZM_CAUSE_EVM"]
CAUSE_NAMES = {REGS[f"ZM_CAUSE_{n}"]: n for n in ("LOS", "WATCHDOG", "SINGULAR", "SLIP", "FRAME", "EVM", "TIMEOUT", "HOST")}
REG_MON_STATUS = REGS["ZM_REG_MON_STATUS"]
REG_MON_LOS = REGS["ZM_REG_MON_LOS"]
REG_CPR_STATUS = REGS["ZM_REG_CPR_STATUS"]
REG_SYNC_MISSES = REGS["ZM_REG_SYNC_MISSES"]

# MON_STATUS fields of the zm_mon specification
ST_LOS = 1 << 0
ST_LOS_LOW = 1 << 1
ST_LOL = 1 << 4
ST_LOL_MISS = 1 << 5
ST_LOL_EVM = 1 << 6
ST_LOL_SLIP = 1 << 7
ST_LOS_DEAD = 1 << 12
ST_LOL_HOLD = 1 << 13
ST_MISSES_SHIFT = 8
# CPR_STATUS field of the zm_cpr specification
CPR_UNCORR_SHIFT = REGS["ZM_CPR_ST_UNCORR"]

# clocks from a cause at the sequencer input to seq_state, from the interface specification
SEQ_DELAY = 2
# clocks from the fourth dead beat to the dead input cause, and from a passed training check to
# the held slip cause (doubt ends in the next clock, which sets the cause), from the zm_mon specification
DEAD_DELAY = 5
HELD_DELAY = 2
# clocks from sy_frame_miss to the miss count and to the frame-miss cause, from the zm_mon specification
MISS_COUNT_DELAY = 1
MISS_CAUSE_DELAY = 2

# clocks with adc_valid low before each beat of the dead input, 1 to 12 and well under the chain latency
SHORT_GAPS = (5, 2, 11, 7, 3, 9, 1, 12)
GAP_BEATS = 512

# commit flags and interrupts of the interface specification
COMMIT_INFLIGHT = 1 << REGS["ZM_COMMIT_INFLIGHT"]
COMMIT_CANCELLED = 1 << REGS["ZM_COMMIT_CANCELLED"]
STATUS_ARMED = 1 << REGS["ZM_STATUS_ARMED"]
STATUS_INFLIGHT = 1 << REGS["ZM_STATUS_INFLIGHT"]
IRQ_COMMIT_DONE = 1 << REGS["ZM_IRQ_COMMIT_DONE"]
IRQ_COMMIT_DEFER = 1 << REGS["ZM_IRQ_COMMIT_DEFER"]
IRQ_COMMIT_REFUSE = 1 << REGS["ZM_IRQ_COMMIT_REFUSE"]
IRQ_COMMITS = IRQ_COMMIT_DONE | IRQ_COMMIT_DEFER | IRQ_COMMIT_REFUSE
REG_MON_LOL = REGS["ZM_REG_MON_LOL"]
REG_ACT_NPHASE = REGS["ZM_REG_SH_NPHASE"] + regs.ACTIVE_OFFSET
TAG_PLT = REGS["ZM_TAG_PLT"]

# MON_LOL words: MISS_MAX 3 in every one, EVM_MAX in bits 15:8, EVM_SHIFT in bits 19:16
LOL_RESET = REGS["ZM_RST_MON_LOL"]
LOL_SHIFT_1 = 0x0001_3003
LOL_TIGHT_SHIFT_0 = 0x0000_0103
LOL_TIGHT_SHIFT_6 = 0x0006_0103
RESET_EVM_SHIFT = 6

# A 30 dB link sits far inside the reset EVM limit of 18.75 %, so even
# blocks of two pilots stay under it.
CLEAN = channel.ChannelConfig(snr_db=30.0, **QUIET)
# pilots in the open block when EVM_SHIFT is lowered, half the reset block
OPEN_PILOTS = 32
# clocks from a MON_LOL write to the EVM restart with blocks of one pilot:
# the next pilot (8 clocks, 16 across a training), the held result until the
# training check passes (16), N (7) and three clocks to seq_state, with margin
ONE_PILOT_RESTART = 96
# superframes watched for a restart after EVM_SHIFT 1 is written, longer
# than 2,048 pilots (8.03 superframes), twice the longest block
SHIFT_WATCH_FRAMES = 10
# superframes watched in DD with every pilot over the limit
DD_WATCH_FRAMES = 3
# clocks an LLR beat that entered demap in LOCKED takes to leave it, with margin
LLR_DRAIN = 8


def cause_name(code):
    return CAUSE_NAMES.get(code, str(code))


def status_of(rec):
    return int(rec.get("mo_status", 0))


def misses_in(status):
    return (status >> ST_MISSES_SHIFT) & 0xF


def misses_of(rec):
    return misses_in(status_of(rec))


def first_clock(records, predicate, since=0):
    """Index of the first record from since on that meets predicate, or None."""
    for clock in range(max(since, 0), len(records)):
        if predicate(records[clock]):
            return clock
    return None


def all_clocks(records, predicate, since=0, until=None):
    """Indices of the records from since up to until (excluded) that meet predicate."""
    end = len(records) if until is None else min(until, len(records))
    return [clock for clock in range(max(since, 0), end) if predicate(records[clock])]


def state_path(records, since=0):
    """(record index, state) of every seq_state change from record since on."""
    path = []
    last = None
    for clock, rec in enumerate(records):
        state = int(rec["seq_state"])
        if state != last:
            if clock >= since:
                path.append((clock, state))
            last = state
    return path


class CauseOrder(TopTest):
    """Fixed-tap lock in QPSK at 20 dB, then an event whose cause and timing are read from the mon records."""

    CHANNEL = channel.ChannelConfig(snr_db=20.0, **QUIET)
    FORMAT = framing.QPSK
    CLOCKS = 12 * 2048 * 3
    PROBE_UNITS = ("mon",)

    async def acquire(self):
        await self.bench.acquire(frames=LOCK_BOUND)

    async def lock(self):
        bench = self.bench
        self.monitor = RecoveryMonitor(bench.dut, bench.decoder)
        bench.adc.monitors.append(self.monitor)
        await self.acquire()
        await bench.run_frames(0.3)
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, (1 << REGS["ZM_IRQ_W"]) - 1)
        self.before = await bench.apb.read_ok(regs.REG_CAUSE)
        bench.log(f"locked, CAUSE 0x{self.before:08x}")

    async def watch_causes(self, clocks, step=32, stop=None):
        """Read CAUSE every step clocks for clocks clocks; return each new restart as (clock, code, state left)."""
        bench = self.bench
        seen = []
        count = self.before >> CAUSE_COUNT_SHIFT
        end = bench.decoder.clock + clocks
        while bench.decoder.clock < end:
            await ClockCycles(bench.dut.clk, step)
            cause = await bench.apb.read_ok(regs.REG_CAUSE)
            if cause >> CAUSE_COUNT_SHIFT != count:
                missed = (cause >> CAUSE_COUNT_SHIFT) - count - 1
                assert missed == 0, f"{missed} restarts between two reads of CAUSE"
                count = cause >> CAUSE_COUNT_SHIFT
                left = (cause >> CAUSE_STATE_SHIFT) & 0xF
                seen.append((bench.decoder.clock, cause & regs.CAUSE_CODE_MASK, left))
                bench.log(f"clock {bench.decoder.clock}: restart {count}, cause {cause_name(cause & regs.CAUSE_CODE_MASK)} "
                          f"from {state_name(left)}")
                if stop is not None and stop(seen):
                    break
        return seen

    def records(self, start):
        """The mon records, and the record index of decoder clock start.

        The probe and the recovery monitor count clocks from different
        starts, so the offset comes from the entries to LOCKED that both saw.
        """
        self.bench.probe.stop()
        records = self.bench.probe.records
        seen = [c for c, s in self.monitor.changes if s == SEQ_LOCKED]
        recorded = [c for c, s in state_path(records) if s == SEQ_LOCKED]
        assert seen and recorded, "no entry to LOCKED in the records"
        offset = seen[0] - recorded[0]
        pairs = list(zip(seen, recorded))
        assert all(a - b == offset for a, b in pairs), f"LOCKED entries {pairs} do not line up"
        return records, start - offset


@pyuvm.test()
class LosDeadInputBetweenGaps(CauseOrder):
    """An all-zero input whose beats arrive between short gaps in adc_valid ends the lock with cause LOS.

    Clocks without a beat do not break the run of dead beats, so the dead
    input cause rises five clocks after the fourth dead beat and the
    sequencer leaves LOCKED for WAIT two clocks later, before the gaps let
    a dead beat reach zm_cpr and turn into a slip or an EVM result.
    """

    SEED = SEED_DEAD_GAPS
    GAPS = SHORT_GAPS

    async def body(self):
        bench = self.bench
        await self.lock()

        # put short gaps before the next beats, then turn the input off
        first_beat = bench.adc.beats + 1
        for beat in range(first_beat, first_beat + GAP_BEATS):
            bench.gaps.add(beat, self.GAPS[beat % len(self.GAPS)])
        start = bench.decoder.clock
        bench.adc.flush()
        bench.link.adc.mode = "zero"
        bench.log(f"input all zero from clock {start}, gaps of {min(self.GAPS)} to {max(self.GAPS)} clocks")
        seen = await self.watch_causes(1024)
        status = await bench.apb.read_ok(REG_MON_STATUS)
        bench.log(f"MON_STATUS 0x{status:08x}")

        # the only restart is LOS from LOCKED
        assert len(seen) == 1, f"restarts during the dead input: {seen}"
        _, code, left = seen[0]
        assert code == CAUSE_LOS and left == SEQ_LOCKED, \
            f"cause {cause_name(code)} from {state_name(left)}, expected LOS from LOCKED"
        assert status & ST_LOS_DEAD, "dead input cause not set during the dead input"

        # bring the input back and wait for the relock
        bench.link.adc.mode = "signal"
        bench.adc.flush()
        await bench.wait_lock(frames=LOCK_BOUND)

        # time the restart from the dead beats at the port
        records, start = self.records(start)
        dead = [clock for clock in range(start, len(records)) if records[clock].get("adc_valid")
                and not any(int(records[clock][f"adc_{lane}"]) for lane in channel.LANES)]
        assert len(dead) >= 4, f"{len(dead)} dead beats recorded"
        fourth = dead[3]
        spacing = np.diff(dead[:4])
        bench.log(f"first dead beats at clocks {dead[:4]}, {spacing.tolist()} clocks apart")
        assert np.all(spacing > 1), "the first four dead beats came back to back"
        los = first_clock(records, lambda r: status_of(r) & ST_LOS_DEAD, since=start)
        path = state_path(records, start)
        bench.log(f"dead input cause at clock {los}, states {[(c, state_name(s)) for c, s in path[:4]]}")
        assert los == fourth + DEAD_DELAY, f"dead input cause at clock {los}, expected {fourth + DEAD_DELAY}"
        assert path and path[0] == (los + SEQ_DELAY, SEQ_WAIT), \
            f"first state change {path[:1]}, expected WAIT at clock {los + SEQ_DELAY}"

        # nothing from the dead input reached the loss-of-lock checks first
        lol = first_clock(records, lambda r: status_of(r) & ST_LOL or r.get("cp_uncorrectable"), since=start)
        assert lol is None or lol > path[0][0], f"loss-of-lock cause or uncorrectable slip at clock {lol}"
        bench.check_boundaries()


@pyuvm.test()
class LosWeakInput(CauseOrder):
    """The input falls to a level under the LOS limit that is not dead over sample lanes 0 to 3.

    Only the ingress statistics strobe decides LOS, so the pilot EVM or an
    uncorrectable slip ends the lock first. LOS rises in the clock after the
    first strobe that reports the low power, and the sequencer enters WAIT
    two clocks later.
    """

    SEED = SEED_WEAK
    # rms level per component in LSB: a mean complex power of about 29 LSB^2 against the limit of 32,
    # and a sum of eight squares under the limit once in about 40 beats
    WEAK_RMS = 3.8
    CLOCKS = 14 * 2048 * 3

    async def body(self):
        bench = self.bench
        await self.lock()
        los_word = await bench.apb.read_ok(REG_MON_LOS)
        power_min = los_word & 0xFFFF

        # weaken the input just after an ingress statistics strobe
        await RisingEdge(bench.dut.ig_stat_valid)
        start = bench.decoder.clock
        normal = bench.link.adc.scale
        bench.adc.flush()
        bench.link.adc.scale = self.WEAK_RMS / np.sqrt(0.5)
        bench.log(f"input at {self.WEAK_RMS} LSB rms from clock {start}, PWR_MIN {power_min}")
        seen = await self.watch_causes(3 * 2048, stop=lambda s: s[-1][1] == CAUSE_LOS)
        status = await bench.apb.read_ok(REG_MON_STATUS)
        bench.log(f"MON_STATUS 0x{status:08x}, restarts {[(c, cause_name(k), state_name(s)) for c, k, s in seen]}")

        # a slip or EVM restart from LOCKED first, then LOS
        assert len(seen) >= 2, f"restarts during the weak input: {seen}"
        assert seen[0][1] in (CAUSE_SLIP, CAUSE_EVM) and seen[0][2] == SEQ_LOCKED, \
            f"first restart {cause_name(seen[0][1])} from {state_name(seen[0][2])}, expected SLIP or EVM from LOCKED"
        assert seen[-1][1] == CAUSE_LOS, f"last restart {cause_name(seen[-1][1])}, expected LOS"
        assert all(code not in (CAUSE_LOS, REGS["ZM_CAUSE_WATCHDOG"]) for _, code, _ in seen[:-1]), \
            "a loss of signal before the last restart"

        # bring the level back and wait for the relock
        bench.adc.flush()
        bench.link.adc.scale = normal
        await bench.wait_lock(frames=LOCK_BOUND)

        # LOS from the first strobe with a power under the limit, and never from the dead input check
        records, start = self.records(start)

        def power(clock):
            return min(int(records[clock]["ig_power_x"]) >> 8, int(records[clock]["ig_power_y"]) >> 8)

        strobes = [clock for clock in range(start, len(records)) if records[clock].get("ig_stat_valid")]
        low = [clock for clock in strobes if power(clock) < power_min]
        assert low, "no ingress statistics strobe reported the low power"
        strobe = low[0]
        bench.log("strobes after the weak input starts (clock, lower power in LSB^2): "
                  + ", ".join(f"({clock}, {power(clock)})" for clock in strobes[:5]))
        weak_end = next((clock for clock in strobes if clock > strobe and power(clock) >= power_min), None)
        dead = first_clock(records, lambda r: status_of(r) & ST_LOS_DEAD, since=start)
        assert dead is None, f"dead input cause at clock {dead}"
        los = first_clock(records, lambda r: status_of(r) & ST_LOS, since=start)
        assert los == strobe + 1, f"LOS at clock {los}, expected {strobe + 1}, the clock after the low-power strobe"
        assert status_of(records[los]) & ST_LOS_LOW, "LOS without the low-power cause"
        path = state_path(records, start)
        bench.log(f"states from the weak input (clock, state): {[(c, state_name(s)) for c, s in path]}")
        waits = [c for c, s in path if s == SEQ_WAIT]
        assert waits and waits[0] == los + SEQ_DELAY, f"WAIT entered at {waits[:1]}, expected {los + SEQ_DELAY}"
        first_restart = [c for c, s in path if s == SEQ_FRAME]
        assert first_restart and first_restart[0] < los, "no restart at FRAME before the low-power strobe"
        assert weak_end is None or all(s == SEQ_WAIT for c, s in path if los + SEQ_DELAY <= c < weak_end), \
            "the sequencer left WAIT while the strobes reported the low power"
        bench.check_boundaries()


@pyuvm.test()
class SlipWhileMissCounted(CauseOrder):
    """A corrupted training, then a half-turn phase pulse over one pilot of the same superframe.

    The training check fails once, so zm_mon counts a miss and holds the
    uncorrectable slip. The next training check passes and ends the doubt,
    and the held slip then restarts the sequencer with cause SLIP, up to one
    superframe after the slip.
    """

    SEED = SEED_SLIP_MISS
    PULSE_BLOCK = 100

    async def body(self):
        bench = self.bench
        await self.lock()
        rng = np.random.default_rng(self.SEED + 10)
        p = bench.p

        # corrupt the training of the next sent superframe and turn one of its pilots by half a turn
        target = len(bench.link.optical.frames)
        base = target * framing.SF_LEN + framing.TRN_LEN
        pulse = (base + self.PULSE_BLOCK * framing.BLK_LEN + 10, base + (self.PULSE_BLOCK + 1) * framing.BLK_LEN + 10)
        bench.cfg.phase_steps = ((pulse[0], np.pi), (pulse[1], -np.pi))
        corrupt = np.array([k for k in framing.TRN_POS if k % p != p - 1])
        plain = bench.link.tx.next_frame

        def next_frame():
            frame = plain()
            if frame.index == target:
                bits = rng.integers(0, 2, size=(2, corrupt.size, 2))
                frame.symbols[:, corrupt] = framing.corner(bits[..., 0], bits[..., 1], frame.fmt)
                bench.log(f"sent superframe {frame.index}: training corrupted, half-turn pulse on the pilot of "
                          f"block {self.PULSE_BLOCK + 1}")
            return frame

        bench.link.tx.next_frame = next_frame
        start = bench.decoder.clock
        seen = await self.watch_causes(4 * 2048, stop=lambda s: True)
        bench.log(f"restarts {[(c, cause_name(k), state_name(s)) for c, k, s in seen]}")
        assert len(seen) == 1, f"{len(seen)} restarts after the pulse, expected one"
        _, code, left = seen[0]
        assert code == CAUSE_SLIP and left == SEQ_LOCKED, \
            f"cause {cause_name(code)} from {state_name(left)}, expected SLIP from LOCKED"
        await bench.wait_lock(frames=LOCK_BOUND)

        # the slip comes while the miss is counted and is reported when the next check passes
        records, start = self.records(start)
        slip = first_clock(records, lambda r: r.get("cp_uncorrectable"), since=start)
        assert slip is not None, "no uncorrectable slip from the half-turn pulse"
        at_slip = status_of(records[slip + 1])
        misses = (at_slip >> ST_MISSES_SHIFT) & 0xF
        bench.log(f"uncorrectable slip at clock {slip}, MON_STATUS 0x{at_slip:08x} after it")
        assert at_slip & ST_LOL_HOLD and misses == 1, "the slip did not come while one miss was counted"
        miss = first_clock(records, lambda r: r.get("sy_frame_miss"), since=start)
        passed = first_clock(records, lambda r: r.get("sy_frame_ok"), since=slip)
        assert miss is not None and miss < slip, "no training miss before the slip"
        restart = first_clock(records, lambda r: int(r["seq_state"]) != SEQ_LOCKED, since=start)
        lol = first_clock(records, lambda r: status_of(r) & ST_LOL, since=start)
        bench.log(f"training miss at clock {miss}, next check passed at {passed}, mo_lol at {lol}, "
                  f"restart at {restart}, {restart - slip} clocks after the slip")
        assert passed is not None and lol is not None and lol > passed, "loss of lock before the next check passed"
        first_slip = first_clock(records, lambda r: status_of(r) & ST_LOL_SLIP, since=start)
        assert first_slip == passed + HELD_DELAY, \
            f"LOL_SLIP at clock {first_slip}, expected {passed + HELD_DELAY}, {HELD_DELAY} after the check passed"
        assert lol == first_slip + 1, f"mo_lol at clock {lol}, LOL_SLIP at {first_slip}"
        assert restart == lol + SEQ_DELAY, f"restart at clock {restart}, expected {lol + SEQ_DELAY}"
        assert restart - slip <= bench.beats_per_frame + 64 // p + 16, "slip reported more than one superframe late"
        bench.check_boundaries()


class PilotCounter:
    """Pilots of the open EVM block at the zm_mon input, by the rule of the zm_mon specification.

    A valid cpr output beat with the plt tag counts while seq_state is DD or
    LOCKED, and leaving those states empties the block. The count is of
    pilots since DD was entered, so the open block holds the count modulo
    the block length while the length is unchanged. The counter also keeps
    the clocks with llr_valid high.
    """

    def __init__(self, dut, decoder):
        self.decoder = decoder
        self.state = dut.seq_state
        self.valid = dut.cp_valid
        self.read_tag = dut.cp_tag._handle.get_signal_val_binstr
        self.llr_valid = dut.llr_valid
        self.pilots = 0
        self.llr_clocks = []

    def sample(self):
        if int(self.llr_valid.value):
            self.llr_clocks.append(self.decoder.clock)
        if int(self.state.value) not in (SEQ_DD, SEQ_LOCKED):
            self.pilots = 0
            return
        if int(self.valid.value) and self.read_tag()[-1 - TAG_PLT] == "1":
            self.pilots += 1


def changes_since(monitor, clock):
    """(clock, state) of every seq_state change from clock on."""
    return [(c, s) for c, s in monitor.changes if c >= clock]


def path_text(monitor, since):
    return ", ".join(f"{state_name(s)} at +{c - since}" for c, s in changes_since(monitor, since))


@pyuvm.test()
class CommitStrobeZero(CauseOrder):
    """COMMIT writes with pstrb zero, after a cancel and while a commit is armed or in flight, change nothing.

    The shadow test-phase count is 16 throughout, so a commit that the
    write started would show in ACT_NPHASE.
    """

    SEED = SEED_COMMIT_STROBE
    PROBE = False
    CLOCKS = 14 * 2048 * 3

    async def commit_state(self):
        """COMMIT_STATUS, the COMMIT word, the commit bits of STATUS and IRQ_STATUS."""
        apb = self.bench.apb
        status = await apb.read_ok(regs.REG_COMMIT_STATUS)
        word = await apb.read_ok(regs.REG_COMMIT)
        armed = (await apb.read_ok(regs.REG_STATUS)) & (STATUS_ARMED | STATUS_INFLIGHT)
        irq_status = await apb.read_ok(regs.REG_IRQ_STATUS)
        return status, word, armed, irq_status

    async def strobe_zero(self, data):
        result = await self.bench.apb.write(regs.REG_COMMIT, data, strb=0)
        clock = self.bench.decoder.clock
        self.bench.log(f"clock {clock}: COMMIT 0x{data:08x} written with pstrb 0, pslverr {int(result.slverr)}")
        return result, clock

    async def body(self):
        bench = self.bench
        await self.lock()
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_COMMITS)
        await bench.apb.write_ok(regs.REG_SH_NPHASE, 16)
        lock_handle = getattr(bench.dut, "cm_bank_lock", None)

        # arm a commit three superframes ahead and cancel it
        sf = await bench.frame_index()
        cancelled = (sf + 3) & 0xFFFF
        await bench.apb.write_ok(regs.REG_COMMIT, cancelled)
        await bench.apb.write_ok(regs.REG_COMMIT_CANCEL, 1)
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, (1 << REGS["ZM_IRQ_W"]) - 1)
        before = await self.commit_state()
        bench.log(f"commit for superframe {cancelled} cancelled: COMMIT_STATUS 0x{before[0]:08x}, COMMIT 0x{before[1]:08x}")
        assert before[0] == COMMIT_CANCELLED | cancelled << 16, f"COMMIT_STATUS 0x{before[0]:08x} after the cancel"

        # a write with no strobe answers without error and changes nothing
        result, written = await self.strobe_zero((sf + 2) & 0xFFFF)
        after = await self.commit_state()
        bank_lock = int(lock_handle.value) if lock_handle is not None else None
        bench.log(f"after it: COMMIT_STATUS 0x{after[0]:08x}, COMMIT 0x{after[1]:08x}, STATUS commit bits 0x{after[2]:x}, "
                  f"IRQ_STATUS 0x{after[3]:08x}, cm_bank_lock {bank_lock}")
        assert not result.slverr, "COMMIT write with pstrb 0 refused"
        assert after[0] == before[0], f"COMMIT_STATUS 0x{before[0]:08x} became 0x{after[0]:08x}"
        assert after[1] == before[1], f"COMMIT reads 0x{after[1]:08x}, was 0x{before[1]:08x}"
        assert after[2] == 0, f"STATUS shows a commit armed or in flight (0x{after[2]:x})"
        assert after[3] & IRQ_COMMITS == 0, f"commit interrupt raised, IRQ_STATUS 0x{after[3]:08x}"
        assert bank_lock in (None, 0), "cm_bank_lock high"

        # nothing is applied on either target
        await bench.run_frames(3.2)
        later = await self.commit_state()
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        bench.log(f"3.2 superframes later: COMMIT_STATUS 0x{later[0]:08x}, IRQ_STATUS 0x{later[3]:08x}, ACT_NPHASE {active}")
        assert later[0] == before[0], f"COMMIT_STATUS 0x{before[0]:08x} became 0x{later[0]:08x}"
        assert active == 32, f"ACT_NPHASE {active}, a commit was applied"
        assert later[3] & IRQ_COMMITS == 0, f"commit interrupt raised, IRQ_STATUS 0x{later[3]:08x}"
        rises = [c for c in self.monitor.irq_rises if c >= written]
        assert not rises, f"irq rose at clocks {rises}"

        # while a commit is armed, a write with no strobe is not refused and keeps the target
        sf = await bench.frame_index()
        target = (sf + 3) & 0xFFFF
        await bench.apb.write_ok(regs.REG_COMMIT, target)
        result, _ = await self.strobe_zero((sf + 2) & 0xFFFF)
        status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"commit armed for superframe {target}: COMMIT_STATUS 0x{status:08x}, IRQ_STATUS 0x{irq_status:08x}")
        assert status == regs.COMMIT_ARMED | target << 16, f"COMMIT_STATUS 0x{status:08x}, expected ARMED for {target}"
        assert not irq_status & IRQ_COMMIT_REFUSE, f"COMMIT_REFUSE raised, IRQ_STATUS 0x{irq_status:08x}"

        # and again while its token is in flight
        for _ in range(4 * bench.beats_per_frame):
            status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
            if status & (COMMIT_INFLIGHT | regs.COMMIT_DONE):
                break
        assert status & COMMIT_INFLIGHT, f"token never seen in flight, COMMIT_STATUS 0x{status:08x}"
        result, written = await self.strobe_zero((target + 1) & 0xFFFF)
        status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
        assert not status & regs.COMMIT_REFUSED, f"REFUSED set in flight, COMMIT_STATUS 0x{status:08x}"

        # the commit completes on its target
        for _ in range(8):
            status = await bench.apb.read_ok(regs.REG_COMMIT_STATUS)
            if status & regs.COMMIT_DONE:
                break
            await bench.clocks(bench.beats_per_frame // 4)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        active = await bench.apb.read_ok(REG_ACT_NPHASE)
        rises = [c for c in self.monitor.irq_rises if c >= written - 1]
        bench.log(f"commit done: COMMIT_STATUS 0x{status:08x}, IRQ_STATUS 0x{irq_status:08x}, ACT_NPHASE {active}, "
                  f"irq rose at {rises}")
        assert status == regs.COMMIT_DONE | target << 16, f"COMMIT_STATUS 0x{status:08x}, expected DONE for {target}"
        assert irq_status & IRQ_COMMITS == IRQ_COMMIT_DONE, f"IRQ_STATUS 0x{irq_status:08x}, expected COMMIT_DONE only"
        assert rises and rises[0] > written, "the commit was done before the write in flight"
        assert active == 16, f"ACT_NPHASE {active}, expected the committed 16"
        value, _ = await bench.status()
        assert value & regs.STATUS_LOCKED, "lock lost"


class EvmLimit(CauseOrder):
    """Fixed-tap lock in QPSK at 30 dB, then MON_LOL writes, with the pilots of the open EVM block counted."""

    CHANNEL = CLEAN

    async def lock(self):
        self.counter = PilotCounter(self.bench.dut, self.bench.decoder)
        self.bench.adc.monitors.append(self.counter)
        await super().lock()

    async def wait_pilots(self, predicate, limit=4096):
        """Wait clock by clock until predicate(pilots since DD entry) holds."""
        clk = self.bench.dut.clk
        for _ in range(limit):
            if predicate(self.counter.pilots):
                return self.counter.pilots
            await ClockCycles(clk, 1)
        raise AssertionError(f"pilot count {self.counter.pilots} not reached within {limit} clocks")

    async def cause(self):
        value = await self.bench.apb.read_ok(regs.REG_CAUSE)
        return value & regs.CAUSE_CODE_MASK, (value >> CAUSE_STATE_SHIFT) & 0xF, value >> CAUSE_COUNT_SHIFT


@pyuvm.test()
class EvmShiftLowered(EvmLimit):
    """EVM_SHIFT lowered while the open block holds more pilots than the new block.

    First to 1 at the reset EVM_MAX, which must leave the lock alone, then
    to 0 with EVM_MAX 1, where the next pilot alone must end a block over
    the limit and restart the sequencer with cause EVM.
    """

    SEED = SEED_EVM_SHIFT
    CLOCKS = 20 * 2048 * 3

    async def body(self):
        bench = self.bench
        await self.lock()
        count = self.before >> CAUSE_COUNT_SHIFT
        block = 1 << RESET_EVM_SHIFT

        # lower the block to two pilots in the middle of a block of 64
        await self.wait_pilots(lambda pilots: pilots % block == OPEN_PILOTS)
        await bench.apb.write_ok(REG_MON_LOL, LOL_SHIFT_1)
        start = bench.decoder.clock
        held = self.counter.pilots % block
        bench.log(f"clock {start}: MON_LOL 0x{LOL_SHIFT_1:08x} written with {held} pilots in the open block")
        assert held > 2, f"{held} pilots in the open block at the write"

        # a healthy link stays locked with blocks of two pilots
        seen = await self.watch_causes(SHIFT_WATCH_FRAMES * bench.beats_per_frame, step=256, stop=lambda s: True)
        if seen:
            clock, code, left = seen[0]
            raise AssertionError(f"restart with cause {cause_name(code)} from {state_name(left)} "
                                 f"{(clock - start) / bench.beats_per_frame:.2f} superframes after EVM_SHIFT 1 was "
                                 f"written on a link inside the limit")
        assert not changes_since(self.monitor, start), f"sequencer left LOCKED: {path_text(self.monitor, start)}"
        status = await bench.apb.read_ok(REG_MON_STATUS)
        bench.log(f"no restart in {SHIFT_WATCH_FRAMES} superframes, MON_STATUS 0x{status:08x}")

        # back to blocks of 64, then to one pilot with every pilot over the limit
        await bench.apb.write_ok(REG_MON_LOL, LOL_RESET)
        mark = self.counter.pilots
        await self.wait_pilots(lambda pilots: pilots - mark >= OPEN_PILOTS + 8)
        await bench.apb.write_ok(REG_MON_LOL, LOL_TIGHT_SHIFT_0)
        start = bench.decoder.clock
        held = self.counter.pilots - mark
        bench.log(f"clock {start}: MON_LOL 0x{LOL_TIGHT_SHIFT_0:08x} written, {held} pilots since EVM_SHIFT 6")
        await bench.clocks(ONE_PILOT_RESTART)
        left = [c for c, s in changes_since(self.monitor, start) if s != SEQ_LOCKED]
        code, state, now = await self.cause()
        bench.log(f"states after the write: {path_text(self.monitor, start) or 'LOCKED'}, CAUSE {cause_name(code)} "
                  f"from {state_name(state)}, count {now}")
        assert left, f"still LOCKED {ONE_PILOT_RESTART} clocks after EVM_MAX 1 with blocks of one pilot"
        assert code == CAUSE_EVM and state == SEQ_LOCKED, f"cause {cause_name(code)} from {state_name(state)}, " \
            "expected EVM from LOCKED"
        assert now == count + 1, f"{now - count} restarts, expected one"
        bench.log(f"EVM restart {left[0] - start} clocks after the write")
        bench.check_boundaries()


@pyuvm.test()
class EvmBeforeLock(EvmLimit):
    """EVM_MAX 1 restarts a lock with cause EVM, DD then waits without locking, and a raised limit locks.

    While every pilot is over the limit, the pilot EVM cause keeps DD from
    locking: no LOCKED state, interrupt or LLR beat and no second restart.
    """

    SEED = SEED_EVM_LOCK
    CLOCKS = 16 * 2048 * 3

    async def body(self):
        bench = self.bench
        await self.lock()
        monitor = self.monitor
        count = self.before >> CAUSE_COUNT_SHIFT
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_LOCKED | IRQ_RESTARTS)

        # every pilot over the limit ends the lock at the next block
        await bench.apb.write_ok(REG_MON_LOL, LOL_TIGHT_SHIFT_6)
        start = bench.decoder.clock
        bench.log(f"clock {start}: MON_LOL 0x{LOL_TIGHT_SHIFT_6:08x} written")
        seen = await self.watch_causes(2 * bench.beats_per_frame, stop=lambda s: True)
        assert seen, "no restart within two superframes of EVM_MAX 1"
        _, code, left = seen[0]
        assert code == CAUSE_EVM and left == SEQ_LOCKED, f"cause {cause_name(code)} from {state_name(left)}, " \
            "expected EVM from LOCKED"
        restart = changes_since(monitor, start)[0][0]
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"EVM restart at clock {restart}, IRQ_STATUS 0x{irq_status:08x}")
        assert irq_status & (IRQ_LOCKED | IRQ_RESTARTS) == IRQ_LOL, f"IRQ_STATUS 0x{irq_status:08x}, expected LOL only"
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, irq_status)
        cleared = bench.decoder.clock

        # DD waits while the limit is exceeded
        end = restart + DD_WATCH_FRAMES * bench.beats_per_frame
        now = count + 1
        while bench.decoder.clock < end and monitor.last_state != SEQ_LOCKED and now == count + 1:
            await bench.clocks(256)
            _, _, now = await self.cause()
        path = changes_since(monitor, restart)
        bench.log(f"states after the restart: {path_text(monitor, restart)}")
        locked = [c for c, s in path if s == SEQ_LOCKED]
        assert not locked, f"LOCKED entered {locked[0] - restart} clocks after the EVM restart with every pilot " \
            "over the limit"
        assert now == count + 1, f"restart count {now}, expected {count + 1}"
        order = [SEQ_FRAME, SEQ_FOE, SEQ_CPR, SEQ_DD]
        assert [s for _, s in path if s in order] == order, "state path is not FRAME, FOE, CPR, DD"
        assert monitor.last_state == SEQ_DD, f"in {state_name(monitor.last_state)}, expected DD"
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        assert irq_status & (IRQ_LOCKED | IRQ_RESTARTS) == 0, f"IRQ_STATUS 0x{irq_status:08x} while waiting in DD"
        rises = [c for c in monitor.irq_rises if c > cleared]
        assert not rises, f"irq rose at clocks {rises} while waiting in DD"
        beats = [c for c in self.counter.llr_clocks if c > restart + LLR_DRAIN]
        assert not beats, f"{len(beats)} LLR beats while waiting in DD, the first at clock {beats[0]}"

        # the reset limit lets DD lock
        await bench.apb.write_ok(REG_MON_LOL, LOL_RESET)
        raised = bench.decoder.clock
        limit = raised + 2 * bench.beats_per_frame
        while bench.decoder.clock < limit and monitor.last_state != SEQ_LOCKED:
            await bench.clocks(256)
        bench.log(f"states after EVM_MAX 0x30: {path_text(monitor, raised)}")
        assert monitor.last_state == SEQ_LOCKED, \
            f"in {state_name(monitor.last_state)} two superframes after EVM_MAX was raised, expected LOCKED"
        assert [s for _, s in changes_since(monitor, raised)] == [SEQ_LOCKED], "DD was left other than for LOCKED"
        locked_at = monitor.changes[-1][0]
        await bench.run_frames(0.3)
        code, _, now = await self.cause()
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        rises = [c for c in monitor.irq_rises if c >= locked_at]
        beats = [c for c in self.counter.llr_clocks if c > locked_at]
        bench.log(f"LOCKED {(locked_at - raised) / bench.beats_per_frame:.2f} superframes after the raise, "
                  f"IRQ_STATUS 0x{irq_status:08x}, irq rose at {rises[:1]}, {len(beats)} LLR beats since")
        assert now == count + 1, f"restart count {now}, expected {count + 1}"
        assert irq_status & (IRQ_LOCKED | IRQ_RESTARTS) == IRQ_LOCKED, f"IRQ_STATUS 0x{irq_status:08x}, expected LOCKED"
        assert rises, "irq did not rise on LOCKED"
        assert beats, "no LLR beat after the lock"
        bench.check_boundaries()


class TrainingCorruption(CauseOrder):
    """Fixed-tap lock in QPSK at 30 dB, then whole trainings replaced by random corners on both polarizations."""

    CHANNEL = channel.ChannelConfig(snr_db=30.0, **QUIET)
    PROBE_UNITS = ("cpr", "mon")
    CORRUPTED = 1

    async def lock(self):
        await super().lock()
        bench = self.bench

        # run a superframe more, so that the one before the corrupted training leaves whole in LOCKED
        await bench.run_frames(1.0)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_RESTARTS)
        self.cpr_before = await bench.apb.read_ok(REG_CPR_STATUS)
        self.misses_before = await bench.apb.read_ok(REG_SYNC_MISSES)
        status = await bench.apb.read_ok(REG_MON_STATUS)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"before the corruption: CPR_STATUS 0x{self.cpr_before:08x}, SYNC_MISSES {self.misses_before}, "
                  f"MON_STATUS 0x{status:08x}, IRQ_STATUS 0x{irq_status:08x}")
        assert not irq_status & IRQ_RESTARTS, f"restart interrupt before the corruption: IRQ_STATUS 0x{irq_status:08x}"
        assert misses_in(status) == 0 and not status & ST_LOL, \
            f"miss or LOL cause before the corruption, MON_STATUS 0x{status:08x}"

    def corrupt(self):
        """Replace the training of the next CORRUPTED sent superframes; return the index of the first."""
        bench = self.bench
        rng = np.random.default_rng(self.SEED + 10)
        first = len(bench.link.optical.frames)
        plain = bench.link.tx.next_frame

        def next_frame():
            frame = plain()
            if first <= frame.index < first + self.CORRUPTED:
                bits = rng.integers(0, 2, size=(2, framing.TRN_LEN, 2))
                frame.symbols[:, framing.TRN_POS] = framing.corner(bits[..., 0], bits[..., 1], frame.fmt)
                bench.log(f"sent superframe {frame.index}: the 64 training symbols of X and Y replaced "
                          "by random corners")
            return frame

        bench.link.tx.next_frame = next_frame
        self.corrupted = range(first, first + self.CORRUPTED)
        return first

    def uncorrectable(self, cpr_status):
        return ((cpr_status >> CPR_UNCORR_SHIFT) & 0xFF) - ((self.cpr_before >> CPR_UNCORR_SHIFT) & 0xFF)

    def check_data(self, required):
        """No bit error in the data of any whole output superframe, and the superframes in required among them.

        A training that its check rejects may cost its own symbols, which
        carry no data, and nothing else, so the data after the last pilot
        before a corrupted training are checked like every other symbol.
        """
        bench = self.bench
        bench.check_decoder(min_frames=1)
        whole = [k for k, f in enumerate(bench.decoder.frames) if f["beats"] == bench.beats_per_frame]
        after_last_pilot = framing.DATA_POS > framing.PILOT_POS[-1]
        sent = set()
        wrong_frames = []
        for k in whole:
            index, _ = bench.decoder.compare(bench.link.optical.frames, k)
            sent.add(index)
            frame = bench.link.optical.frames[index]
            nbits = framing.bits_per_symbol(frame.fmt)
            hard = (bench.decoder.frame_llrs(k)[:, framing.DATA_POS, :nbits] < 0).astype(np.uint8)
            wrong = np.any(hard != frame.bits[:, framing.DATA_POS, :nbits], axis=2)
            count = wrong.sum(axis=1)
            tail = wrong[:, after_last_pilot].sum(axis=1)
            where = ""
            if wrong.any():
                symbols = framing.DATA_POS[wrong.any(axis=0)]
                where = f", symbols {symbols.min()} to {symbols.max()}"
                wrong_frames.append(f"{index}: X/Y {count[0]}/{count[1]}, {tail[0]}/{tail[1]} after the last pilot"
                                    f"{where}")
            before = " (before a corrupted training)" if (index + 1) in self.corrupted else ""
            bench.log(f"sent superframe {index}{before}: wrong data symbols X/Y {count[0]}/{count[1]}, "
                      f"after its last pilot {tail[0]}/{tail[1]}{where}")
        missing = sorted(set(required) - sent)
        assert not missing, f"sent superframes {missing} not among the whole output superframes {sorted(sent)}"
        assert not wrong_frames, "wrong data symbols in sent superframes " + "; ".join(wrong_frames)


@pyuvm.test()
class CorruptedTraining(TrainingCorruption):
    """One training replaced by random corners on both polarizations, with its pilots and data unchanged.

    The training check fails once, so zm_mon counts one miss, and the next
    check passes and clears it. The corrupted references reach zm_cpr
    before the check closes, and none of them may end the lock: no restart,
    no slip cause, no uncorrectable slip and no bit error in the data.
    """

    SEED = SEED_CORRUPT_ONCE
    CORRUPTED = 1
    WATCH_FRAMES = 4

    async def body(self):
        bench = self.bench
        await self.lock()
        target = self.corrupt()
        start = bench.decoder.clock

        # watch CAUSE over the corrupted training, the next good one and the data after them
        seen = await self.watch_causes(self.WATCH_FRAMES * bench.beats_per_frame)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        cpr_status = await bench.apb.read_ok(REG_CPR_STATUS)
        misses = await bench.apb.read_ok(REG_SYNC_MISSES)
        status = await bench.apb.read_ok(REG_MON_STATUS)
        bench.log(f"after {self.WATCH_FRAMES} superframes: CAUSE 0x{cause:08x}, IRQ_STATUS 0x{irq_status:08x}, "
                  f"CPR_STATUS 0x{cpr_status:08x}, SYNC_MISSES {misses}, MON_STATUS 0x{status:08x}")

        # expect no restart, cause or interrupt
        assert not seen, "restarts after the corrupted training, expected none: " \
            f"{[(c, cause_name(k), state_name(s)) for c, k, s in seen]}"
        assert cause == self.before, f"CAUSE 0x{cause:08x}, 0x{self.before:08x} before the corrupted training"
        assert not irq_status & IRQ_RESTARTS, f"restart interrupts 0x{irq_status & IRQ_RESTARTS:x}, expected none"
        rises = [c for c in self.monitor.irq_rises if c >= start]
        assert not rises, f"irq rose at clocks {rises[:4]}"
        assert self.uncorrectable(cpr_status) == 0, \
            f"CPR_STATUS.UNCORR rose by {self.uncorrectable(cpr_status)} on the corrupted training"
        assert cpr_status == self.cpr_before, \
            f"CPR_STATUS 0x{cpr_status:08x}, 0x{self.cpr_before:08x} before the corrupted training"

        # expect one miss, cleared by the next training
        assert misses - self.misses_before == 1, f"SYNC_MISSES rose by {misses - self.misses_before}, expected 1"
        assert misses_in(status) == 0, f"MON_STATUS.MISSES {misses_in(status)} at the end"
        records, start = self.records(start)
        miss_clocks = all_clocks(records, lambda r: r.get("sy_frame_miss"), since=start)
        assert len(miss_clocks) == 1, f"training misses at clocks {miss_clocks}, expected one"
        miss = miss_clocks[0]
        passed = first_clock(records, lambda r: r.get("sy_frame_ok"), since=miss)
        uncorrectable = all_clocks(records, lambda r: r.get("cp_uncorrectable"), since=start)
        bench.log(f"training miss at clock {miss}, next check passed at {passed}, "
                  f"cp_uncorrectable at {uncorrectable[:4]}")
        assert passed is not None and passed + MISS_COUNT_DELAY < len(records), "no passing check after the miss"
        counted = misses_of(records[miss + MISS_COUNT_DELAY])
        cleared = misses_of(records[passed + MISS_COUNT_DELAY])
        assert counted == 1, f"MON_STATUS.MISSES {counted} after the miss, expected 1"
        assert cleared == 0, f"MON_STATUS.MISSES {cleared} after the next check passed, expected 0"
        causes = all_clocks(records, lambda r: status_of(r) & (ST_LOL | ST_LOL_MISS | ST_LOL_EVM | ST_LOL_SLIP),
                            since=start)
        assert not causes, f"LOL cause in MON_STATUS 0x{status_of(records[causes[0]]):08x} at clock {causes[0]}"

        # check the data of the superframes before, at and after the corrupted training, then the unit models
        self.check_data([target - 1, target, target + 1])
        bench.check_boundaries()


for _seed in SEEDS_CORRUPT_ONCE:
    _name = f"CorruptedTraining{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (CorruptedTraining,), {"SEED": _seed}))


@pyuvm.test()
class CorruptedTrainingThrice(TrainingCorruption):
    """MISS_MAX trainings in a row replaced by random corners, at the reset MON_LOL.

    The last miss sets the frame-miss cause, and the sequencer restarts at
    FRAME with cause FRAME and the FRAME_LOSS interrupt. No slip or EVM
    cause comes before it, the held results go with the restart, and the
    link relocks within four superframes.
    """

    SEED = SEED_CORRUPT_THRICE
    CORRUPTED = 3

    async def body(self):
        bench = self.bench
        lol_word = await bench.apb.read_ok(REG_MON_LOL)
        miss_max = lol_word & 0xF
        assert miss_max == self.CORRUPTED, f"MON_LOL 0x{lol_word:08x}, MISS_MAX {miss_max} at reset"
        await self.lock()
        first = self.corrupt()
        start = bench.decoder.clock

        # wait for the first restart
        seen = await self.watch_causes((self.CORRUPTED + 2) * bench.beats_per_frame, stop=lambda s: True)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        misses = await bench.apb.read_ok(REG_SYNC_MISSES)
        bench.log(f"restarts {[(c, cause_name(k), state_name(s)) for c, k, s in seen]}, "
                  f"IRQ_STATUS 0x{irq_status:08x}, SYNC_MISSES {misses}")
        assert seen, f"no restart within {self.CORRUPTED + 2} superframes of the corruption"
        assert misses - self.misses_before == self.CORRUPTED, \
            f"SYNC_MISSES rose by {misses - self.misses_before} at the restart, expected {self.CORRUPTED}"
        _, code, left = seen[0]
        assert code == CAUSE_FRAME and left == SEQ_LOCKED, \
            f"first restart {cause_name(code)} from {state_name(left)}, expected FRAME from LOCKED"
        assert irq_status & IRQ_RESTARTS == IRQ_FRAME_LOSS, \
            f"restart interrupts 0x{irq_status & IRQ_RESTARTS:x}, expected only FRAME_LOSS (0x{IRQ_FRAME_LOSS:x})"
        restart_clock = next(c for c, s in self.monitor.changes if c >= start and s != SEQ_LOCKED)
        rises = [c for c in self.monitor.irq_rises if c >= start]
        assert rises and 0 <= rises[0] - restart_clock <= IRQ_DELAY, \
            f"irq rises at {rises[:2]}, expected within {IRQ_DELAY} clocks of the restart at {restart_clock}"

        # wait for the relock with no further restart
        await bench.wait_lock(frames=LOCK_BOUND)
        await bench.run_frames(1.2)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        bench.log(f"after the relock: CAUSE 0x{cause:08x}, IRQ_STATUS 0x{irq_status:08x}")
        restarts = (cause >> CAUSE_COUNT_SHIFT) - (self.before >> CAUSE_COUNT_SHIFT)
        assert restarts == 1, f"{restarts} restarts since the corruption, expected one"
        assert irq_status & IRQ_RESTARTS == IRQ_FRAME_LOSS, \
            f"restart interrupts 0x{irq_status & IRQ_RESTARTS:x} after the relock"

        # time the restart from the last miss, with no slip or EVM cause before it
        records, start = self.records(start)
        restart = first_clock(records, lambda r: int(r["seq_state"]) != SEQ_LOCKED, since=start)
        miss_clocks = all_clocks(records, lambda r: r.get("sy_frame_miss"), since=start, until=restart)
        bench.log(f"training misses at clocks {miss_clocks}, restart at {restart}")
        assert len(miss_clocks) == self.CORRUPTED, f"{len(miss_clocks)} training misses before the restart"
        last = miss_clocks[-1]
        counted = misses_of(records[last + MISS_COUNT_DELAY])
        assert counted == self.CORRUPTED, f"MON_STATUS.MISSES {counted} after the last miss"
        cause_clock = first_clock(records, lambda r: status_of(r) & ST_LOL_MISS, since=start)
        lol = first_clock(records, lambda r: status_of(r) & ST_LOL, since=start)
        assert cause_clock == last + MISS_CAUSE_DELAY, \
            f"LOL_MISS at clock {cause_clock}, expected {last + MISS_CAUSE_DELAY}, {MISS_CAUSE_DELAY} after the miss"
        assert lol == cause_clock + 1, f"mo_lol at clock {lol}, LOL_MISS at {cause_clock}"
        assert restart == lol + SEQ_DELAY and int(records[restart]["seq_state"]) == SEQ_FRAME, \
            f"restart to {state_name(int(records[restart]['seq_state']))} at clock {restart}, " \
            f"expected FRAME at {lol + SEQ_DELAY}"
        other = all_clocks(records, lambda r: status_of(r) & (ST_LOL_SLIP | ST_LOL_EVM), since=start, until=restart)
        assert not other, f"slip or EVM cause in MON_STATUS 0x{status_of(records[other[0]]):08x} at clock {other[0]}"

        # check the data of the whole superframes, then the unit models
        # The restart cuts the last corrupted superframe short, so only the ones before it are whole.
        self.check_data(range(first - 1, first + self.CORRUPTED - 1))
        bench.check_boundaries()


# 16QAM with the adaptation owning the taps: the metro channel at 20 dB, acquired blind at the reset
# settings, on channel seeds fixed before any run
SEEDS_BLIND_16QAM = (6321, 6322)
BLIND_16QAM = channel.ChannelConfig(snr_db=20.0, **METRO)
MODE_DECISION = 3
# output SNR the design may lose to the blind float receiver, from the accuracy target
FLOAT_LOSS_DB = 0.4
ERROR_TAIL = 1e-3
# data blocks right after the training that also get their own error bound
WINDOW_BLOCKS = 32
# a carrier phase step of 50 degrees that the phase search follows onto the neighbouring branch, a quarter-turn
# slip, at symbol 16,330, after the last pilot of the superframe before the checked training
STEP_SYMBOL = 16330
STEP_DEGREES = 50.0
# phase-search window half-length at reset (CPR_CTRL.HALF): a symbol whose window holds the step is not counted
STEP_MARGIN = 8


class BlindTraining(TrainingCorruption):
    """16QAM at 20 dB on the metro channel, acquired blind and LOCKED in DD, then one event at a training.

    The data of the superframe before the training, of its own superframe and
    of the next one must keep the error count that white noise at the blind
    float receiver's SNR gives, less the 0.4 dB that the design may lose to
    it, because a training costs no data symbol. The first WINDOW_BLOCKS
    blocks after the training get the same bound on their own.
    """

    CHANNEL = BLIND_16QAM
    FORMAT = framing.QAM16
    PROBE_UNITS = ("cpr", "mon")
    CLOCKS = 16 * 2048 * 3
    WATCH_FRAMES = 4
    CORRUPTED = 0
    EXPECTED_MISSES = 0

    async def acquire(self):
        await blind_acquire(self.bench, frames=LOCK_BOUND)

    async def lock(self):
        await super().lock()
        state = await adapt_state(self.bench)
        value, _ = await self.bench.status()
        assert value & regs.STATUS_LOCKED, f"not LOCKED before the event, STATUS 0x{value:08x}"
        assert state["mode"] == MODE_DECISION, f"FIR error mode {state['mode']} before the event, not decision directed"

    def event(self):
        """Change the next sent superframes; return the index m of the superframe whose training is checked."""
        raise NotImplementedError

    def float_snr(self):
        """Output SNR of the blind float receiver on the same channel and seed, with intact trainings."""
        bench = self.bench
        cfg = bench.cfg
        rx_cfg = float_rx.RxConfig(p=bench.p, ntaps=bench.ntaps, nphases=bench.nphases, fmt=bench.fmt,
                                   cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg))
        link = channel.Link(cfg, bench.seed, bench.fmt, SynthModel(0))
        result, _, _ = float_rx.measure_blind(link, rx_cfg, beats=6 * bench.beats_per_frame, skip_frames=2)
        bench.log(f"blind float receiver: SNR {result.snr_db[0]:.2f}/{result.snr_db[1]:.2f} dB, BER {result.ber:.2e}")
        assert result.ber < 1e-2, f"the float reference did not track this channel (BER {result.ber:.2e})"
        return [s - FLOAT_LOSS_DB for s in result.snr_db]

    def wrong_bits(self, indices):
        """Wrong bits per symbol (2 x SF_LEN) of each sent superframe in indices that left whole."""
        bench = self.bench
        found = {}
        for k, f in enumerate(bench.decoder.frames):
            if f["beats"] != bench.beats_per_frame:
                continue
            index, _ = bench.decoder.compare(bench.link.optical.frames, k)
            if index in indices:
                frame = bench.link.optical.frames[index]
                nbits = framing.bits_per_symbol(frame.fmt)
                hard = (bench.decoder.frame_llrs(k)[:, :, :nbits] < 0).astype(np.uint8)
                found[index] = np.sum(hard != frame.bits[:, :, :nbits], axis=2)
        return found

    def excluded(self, index):
        """Symbols of sent superframe index that are not counted."""
        return np.zeros(framing.SF_LEN, dtype=bool)

    def check_errors(self, target):
        """Bit errors of the data of superframes target - 1 to target + 1, and of the window after the training."""
        bench = self.bench
        snr = self.float_snr()
        nbits = framing.bits_per_symbol(bench.fmt)
        indices = (target - 1, target, target + 1)
        found = self.wrong_bits(indices)
        data = framing.KIND == 2
        window = np.zeros(framing.SF_LEN, dtype=bool)
        window[framing.TRN_LEN: framing.TRN_LEN + WINDOW_BLOCKS * framing.BLK_LEN] = True
        failures = []
        for index in indices:
            assert index in found, f"sent superframe {index} not among the whole output superframes"
            counted = data & ~self.excluded(index)
            parts = [("data", counted)]
            if index == target:
                parts.append((f"first {WINDOW_BLOCKS} blocks", counted & window))
            for name, mask in parts:
                bits = found[index][:, mask]
                symbols = np.count_nonzero(bits, axis=1)
                errors = bits.sum(axis=1)
                limit = channel.error_bound(bench.fmt, snr, int(mask.sum()) * nbits, tail=ERROR_TAIL)
                mean = float(sum(channel.awgn_ber(bench.fmt, s) * int(mask.sum()) * nbits for s in snr))
                wrong = np.flatnonzero(np.any(found[index] * mask, axis=0))
                where = f", symbols {wrong.min()} to {wrong.max()}" if wrong.size else ""
                bench.log(f"sent superframe {index} ({index - target:+d}), {name} ({int(mask.sum())} symbols): "
                          f"wrong symbols X/Y {symbols[0]}/{symbols[1]}, bit errors X/Y {errors[0]}/{errors[1]}, "
                          f"limit {limit} (white-noise mean {mean:.1f}){where}")
                if errors.sum() > limit:
                    failures.append(f"{index} {name}: {errors.sum()} bit errors, limit {limit}")
            blocks = (found[index][:, framing.TRN_LEN:] * counted[framing.TRN_LEN:] > 0).reshape(
                2, -1, framing.BLK_LEN)[:, :, 1:].sum(axis=2)
            for pol in range(2):
                bad = np.flatnonzero(blocks[pol])
                turned = np.flatnonzero(blocks[pol] > framing.BLK_LEN // 4)
                if bad.size:
                    bench.log(f"  pol {'XY'[pol]}: wrong symbols in {bad.size} blocks ({bad.min()} to {bad.max()}), "
                              f"{turned.size} blocks with more than a quarter wrong" +
                              (f" ({turned.min()} to {turned.max()})" if turned.size else ""))
        assert not failures, "bit errors above the white-noise bound: " + "; ".join(failures)

    async def body(self):
        bench = self.bench
        await self.lock()
        target = self.event()
        start = bench.decoder.clock

        # watch CAUSE over the training, the next one and the data after them
        seen = await self.watch_causes(self.WATCH_FRAMES * bench.beats_per_frame)
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        cpr_status = await bench.apb.read_ok(REG_CPR_STATUS)
        misses = await bench.apb.read_ok(REG_SYNC_MISSES)
        status = await bench.apb.read_ok(REG_MON_STATUS)
        state = await adapt_state(bench)
        bench.log(f"after {self.WATCH_FRAMES} superframes: CAUSE 0x{cause:08x}, IRQ_STATUS 0x{irq_status:08x}, "
                  f"CPR_STATUS 0x{cpr_status:08x}, SYNC_MISSES {misses}, MON_STATUS 0x{status:08x}")

        # expect no restart, the stated misses and no uncorrectable slip
        assert not seen, "restarts after the event, expected none: " \
            f"{[(c, cause_name(k), state_name(s)) for c, k, s in seen]}"
        assert cause == self.before, f"CAUSE 0x{cause:08x}, 0x{self.before:08x} before the event"
        assert not irq_status & IRQ_RESTARTS, f"restart interrupts 0x{irq_status & IRQ_RESTARTS:x}, expected none"
        assert self.uncorrectable(cpr_status) == 0, \
            f"CPR_STATUS.UNCORR rose by {self.uncorrectable(cpr_status)} after the event"
        assert misses - self.misses_before == self.EXPECTED_MISSES, \
            f"SYNC_MISSES rose by {misses - self.misses_before}, expected {self.EXPECTED_MISSES}"
        assert misses_in(status) == 0, f"MON_STATUS.MISSES {misses_in(status)} at the end"
        assert state["mode"] == MODE_DECISION, f"FIR error mode {state['mode']} at the end"
        self.check_slips(cpr_status)

        # check the data around the training against the sent bits, then the unit models
        # replay the units even when the data fail, so that both results are logged
        bench.check_decoder(min_frames=3)
        try:
            self.check_errors(target)
        finally:
            bench.check_boundaries()

    def check_slips(self, cpr_status):
        pass


class CorruptedTraining16qam(BlindTraining):
    """One training replaced by random corners on both polarizations, with its pilots and data unchanged.

    zm_adapt is replayed as well, because its decision-directed error must
    not read the references of the training.
    """

    PROBE_UNITS = ("cpr", "mon", "adapt")
    CORRUPTED = 1
    EXPECTED_MISSES = 1

    def event(self):
        return self.corrupt()


class IntactTraining16qam(BlindTraining):
    """The same channel and seed as CorruptedTraining16qam with every training intact, as its control."""

    PROBE_UNITS = ("cpr", "mon", "adapt")

    def event(self):
        self.corrupted = range(0)
        return len(self.bench.link.optical.frames)


class SlipBeforeTraining16qam(BlindTraining):
    """A quarter-turn carrier phase slip after the last pilot of the superframe before a training.

    zm_cpr must correct the slip at the next pilot it uses, and neither the
    slip nor the turned training it leaves may cost a data symbol away from
    the step.
    """

    # the checked training is one superframe later than in the other cases
    WATCH_FRAMES = 5

    def event(self):
        bench = self.bench
        optical = bench.link.optical
        before = len(optical.frames)
        self.step = before * framing.SF_LEN + STEP_SYMBOL
        optical.cfg = dataclasses.replace(optical.cfg, phase_steps=((self.step, np.deg2rad(STEP_DEGREES)),))
        self.corrupted = range(0)
        bench.log(f"carrier phase step of {STEP_DEGREES} degrees at symbol {STEP_SYMBOL} of sent superframe {before}")
        return before + 1

    def excluded(self, index):
        mask = np.zeros(framing.SF_LEN, dtype=bool)
        local = self.step - index * framing.SF_LEN
        mask[max(local - STEP_MARGIN, 0): max(local + STEP_MARGIN + 1, 0)] = True
        return mask

    def check_slips(self, cpr_status):
        slips = ((cpr_status >> REGS["ZM_CPR_ST_SLIPS"]) - (self.cpr_before >> REGS["ZM_CPR_ST_SLIPS"])) & 0xFF
        self.bench.log(f"{slips} corrected slips for one step")
        # a step turns into a slip on a polarization unless the search passes through an in-between phase
        assert 1 <= slips <= 2, f"{slips} corrected slips counted for one step on two polarizations"


for _seed in SEEDS_BLIND_16QAM:
    for _base in (CorruptedTraining16qam, IntactTraining16qam, SlipBeforeTraining16qam):
        _name = f"{_base.__name__}Seed{_seed}"
        globals()[_name] = pyuvm.test()(type(_name, (_base,), {"SEED": _seed}))
