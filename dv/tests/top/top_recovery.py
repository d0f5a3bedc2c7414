"""Recovery from frame loss and from pilot EVM loss of lock, and the checks that every recovery case shares."""

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from zmdv import channel, framing, regs

from .bench import METRO, TopTest

SEED_FRAME_LOSS = 6101
SEED_PILOT_EVM = 6201
SNR_DB = 22.0

_NAMES = regs.load()
SEQ_WAIT = _NAMES["ZM_SEQ_WAIT"]
SEQ_CMA = _NAMES["ZM_SEQ_CMA"]
SEQ_FRAME = _NAMES["ZM_SEQ_FRAME"]
SEQ_FOE = _NAMES["ZM_SEQ_FOE"]
SEQ_CPR = _NAMES["ZM_SEQ_CPR"]
SEQ_DD = _NAMES["ZM_SEQ_DD"]
SEQ_LOCKED = _NAMES["ZM_SEQ_LOCKED"]
CAUSE_FRAME = _NAMES["ZM_CAUSE_FRAME"]
CAUSE_EVM = _NAMES["ZM_CAUSE_EVM"]
IRQ_LOCKED = 1 << _NAMES["ZM_IRQ_LOCKED"]
IRQ_LOL = 1 << _NAMES["ZM_IRQ_LOL"]
IRQ_FRAME_LOSS = 1 << _NAMES["ZM_IRQ_FRAME_LOSS"]
IRQ_RESTARTS = sum(1 << _NAMES[f"ZM_IRQ_{name}"]
                   for name in ("LOS", "LOL", "SLIP", "SINGULAR", "FRAME_LOSS", "TIMEOUT"))
CAUSE_STATE_SHIFT = _NAMES["ZM_CAUSE_STATE"]
CAUSE_COUNT_SHIFT = _NAMES["ZM_CAUSE_COUNT"]
STATE_NAMES = {_NAMES[f"ZM_SEQ_{n}"]: n for n in ("IDLE", "WAIT", "CMA", "FRAME", "FOE", "CPR", "RDE", "DD", "LOCKED")}
# acquisition bound in superframes
ACQUIRE_FRAMES = 4
# foe word changes logged, 2^-12 Rs and more
FREQ_STEP = 1 << 12
# clocks allowed between the state change and the rise of irq
IRQ_DELAY = 4


def state_name(state):
    return STATE_NAMES.get(state, str(state))


class RecoveryMonitor:
    """Sequencer state, irq and the LLR beats after a restart, per clock.

    It samples after the decoder model in the ADC driver, so its clock
    numbers are those of the decoder model. When the LLR stream stops
    outside LOCKED, it tells the decoder model to drop the superframe in
    progress, as the decoder does on a link reset.
    """

    def __init__(self, dut, decoder):
        self.decoder = decoder
        self.state = dut.seq_state
        self.irq = dut.irq
        self.llr_valid = dut.llr_valid
        self.llr_sof = dut.llr_sof
        self.llr_format = dut.llr_format
        self.llr_data = dut.llr_data
        self.fo_freq = dut.fo_freq
        self.fo_lock = dut.fo_lock
        self.changes = []
        self.freq_steps = []
        self.last_freq = 0
        self.last_lock = 0
        self.irq_rises = []
        self.last_state = None
        self.last_irq = 0
        self.recording = False
        self.llr = []

    def sample(self):
        clock = self.decoder.clock
        state = int(self.state.value)
        if state != self.last_state:
            self.changes.append((clock, state))
            self.last_state = state
        freq = self.fo_freq.value.to_signed()
        lock = int(self.fo_lock.value)
        if abs(freq - self.last_freq) >= FREQ_STEP or lock != self.last_lock:
            self.freq_steps.append((clock, state, freq, lock))
        self.last_freq = freq
        self.last_lock = lock
        irq = int(self.irq.value)
        if irq and not self.last_irq:
            self.irq_rises.append(clock)
        self.last_irq = irq
        valid = int(self.llr_valid.value)
        if not valid and state != SEQ_LOCKED and self.decoder.current is not None:
            self.decoder.reset()
        if valid and self.recording:
            self.llr.append((clock, int(self.llr_sof.value), int(self.llr_format.value), int(self.llr_data.value)))


def log_foe_steps(bench, monitor, since):
    """Print the foe word steps and lock changes from clock since on."""
    for clock, state, freq, lock in monitor.freq_steps:
        if clock >= since:
            bench.log(f"clock {clock} in {state_name(state)}: foe word {freq / 2**24:+.6f} Rs, fo_lock {lock}")


def hard_bits(bench, words):
    p = bench.p
    llrs = channel.unpack_many(words, 2 * p * 4, 6).reshape(len(words), 2, p, 4)
    return (llrs.transpose(1, 0, 2, 3).reshape(2, -1, 4) < 0).astype(np.uint8)


def check_resume(bench, monitor, relock):
    """The LLR beats up to the first llr_sof end a sent superframe, and llr_sof starts the next one on its symbol 0."""
    p = bench.p
    beats = [b for b in monitor.llr if b[0] >= relock]
    assert beats, "no LLR beat after the relock"
    sofs = [k for k, b in enumerate(beats) if b[1]]
    assert sofs, "no llr_sof after the relock"
    tail = sofs[0]
    bench.log(f"LLR stream resumes at clock {beats[0][0]}, {tail} beats before the first llr_sof")
    assert tail < bench.beats_per_frame, f"{tail} beats before the first llr_sof"
    frames = bench.link.optical.frames
    following = None
    if tail:
        symbols = np.arange(framing.SF_LEN - tail * p, framing.SF_LEN)
        data = np.isin(symbols, framing.DATA_POS)
        hard = hard_bits(bench, [b[3] for b in beats[:tail]])[:, data, :2]
        errors = [int(np.sum(hard != f.bits[:, symbols[data], :2])) for f in frames]
        best = int(np.argmin(errors))
        bench.log(f"resumed beats are the last {tail} beats of sent superframe {best}, {errors[best]} bit errors")
        if errors[best]:
            wrong = np.any(hard != frames[best].bits[:, symbols[data], :2], axis=2)
            where = symbols[data]
            for pol in range(2):
                positions = where[wrong[pol]]
                if positions.size:
                    bench.log(f"pol {pol}: {positions.size} wrong symbols from symbol {positions[0]} to {positions[-1]}")
        assert errors[best] == 0, f"the {tail} resumed beats match no sent superframe tail"
        following = best + 1
    first = hard_bits(bench, [b[3] for b in beats[tail:tail + bench.beats_per_frame]])
    assert first.shape[1] == framing.SF_LEN, "the superframe after the first llr_sof is not whole"
    errors = [int(np.sum(first[:, framing.DATA_POS, :2] != f.bits[:, framing.DATA_POS, :2])) for f in frames]
    best = int(np.argmin(errors))
    bench.log(f"superframe from the first llr_sof is sent superframe {best}, {errors[best]} bit errors")
    assert errors[best] == 0, "the superframe from the first llr_sof matches no sent superframe"
    if following is not None:
        assert best == following, f"llr_sof starts sent superframe {best}, expected {following}"


class RecoveryTest(TopTest):
    """Fixed-tap lock in QPSK at 22 dB on the metro channel, an impairment, and recovery without a host write."""

    CHANNEL = channel.ChannelConfig(snr_db=SNR_DB, **METRO)
    FORMAT = framing.QPSK
    CLOCKS = 16 * 2048 * 3
    # demap is replayed so that the LLRs after the relock are checked against its model
    PROBE = True
    PROBE_UNITS = ("demap",)
    CAUSE = None
    IRQ = None
    # superframes whose symbols are impaired
    IMPAIRED = 1

    async def configure(self):
        pass

    def impair(self, frame):
        raise NotImplementedError

    def install(self, first):
        """Impair the sent superframes first to first + IMPAIRED - 1 at the transmitter."""
        tx = self.bench.link.tx
        plain = tx.next_frame

        def next_frame():
            frame = plain()
            if first <= frame.index < first + self.IMPAIRED:
                self.impair(frame)
                self.bench.log(f"sent superframe {frame.index} impaired")
            return frame

        tx.next_frame = next_frame

    async def body(self):
        bench = self.bench
        monitor = RecoveryMonitor(bench.dut, bench.decoder)
        self.monitor = monitor
        bench.adc.monitors.append(monitor)
        await self.configure()
        await bench.acquire(frames=ACQUIRE_FRAMES)
        await bench.apb.write_ok(regs.REG_IRQ_ENABLE, IRQ_RESTARTS)
        await bench.run_frames(1.2)
        await bench.apb.write_ok(regs.REG_IRQ_STATUS, 0xFFFFFFFF)
        cause_before = await bench.apb.read_ok(regs.REG_CAUSE)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        assert not irq_status & IRQ_RESTARTS, f"restart interrupt before the impairment: IRQ_STATUS 0x{irq_status:08x}"
        assert not int(bench.dut.irq.value), "irq high before the impairment"

        # impair the first superframe that the channel has not generated yet
        first = len(bench.link.optical.frames)
        first_clock = bench.decoder.clock
        self.install(first)
        bench.log(f"impairing sent superframes {first} to {first + self.IMPAIRED - 1}, CAUSE 0x{cause_before:08x}")

        # wait for the restart
        limit = bench.adc.beats + (self.IMPAIRED + 3) * bench.beats_per_frame
        while bench.adc.beats < limit:
            await ClockCycles(bench.dut.clk, 64)
            if monitor.last_state != SEQ_LOCKED:
                break
        assert monitor.last_state != SEQ_LOCKED, \
            f"still LOCKED {self.IMPAIRED + 3} superframes after the impairment started"
        monitor.recording = True
        last_locked = max(k for k, (_, s) in enumerate(monitor.changes) if s == SEQ_LOCKED)
        restart, restart_state = monitor.changes[last_locked + 1]
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        irq_status = await bench.apb.read_ok(regs.REG_IRQ_STATUS)
        code = cause & regs.CAUSE_CODE_MASK
        left = (cause >> CAUSE_STATE_SHIFT) & 0xF
        count = cause >> CAUSE_COUNT_SHIFT
        after = [state_name(s) for c, s in monitor.changes if c >= restart]
        bench.log(f"restart at clock {restart}: CAUSE 0x{cause:08x} (code {code}, left {state_name(left)}, "
                  f"count {count}), IRQ_STATUS 0x{irq_status:08x}, states since {after}")
        assert code == self.CAUSE, f"cause code {code}, expected {self.CAUSE}"
        assert left == SEQ_LOCKED, f"CAUSE.STATE {state_name(left)}, expected LOCKED"
        assert count == (cause_before >> CAUSE_COUNT_SHIFT) + 1, f"restart count {count}, expected one more"
        assert restart_state == SEQ_FRAME, f"restart at {state_name(restart_state)}, expected FRAME"
        assert irq_status & IRQ_RESTARTS == self.IRQ, \
            f"restart interrupts 0x{irq_status & IRQ_RESTARTS:x}, expected only 0x{self.IRQ:x}"
        rises = [c for c in monitor.irq_rises if c >= restart - IRQ_DELAY]
        assert rises and rises[0] - restart <= IRQ_DELAY, \
            f"irq rises at {rises[:1]}, expected within {IRQ_DELAY} clocks of the restart at {restart}"
        bench.log(f"irq rose {rises[0] - restart} clocks after the state change")

        # wait for the relock within the acquisition bound
        bound = restart + ACQUIRE_FRAMES * bench.beats_per_frame
        while bench.decoder.clock < bound and monitor.last_state != SEQ_LOCKED:
            await ClockCycles(bench.dut.clk, 256)
        path = [(c - restart, state_name(s)) for c, s in monitor.changes if c >= restart]
        bench.log(f"states after the restart (clock offset, state): {path}")
        assert monitor.last_state == SEQ_LOCKED, \
            f"no relock within {ACQUIRE_FRAMES} superframes of the restart, in {state_name(monitor.last_state)}"
        relock = monitor.changes[-1][0]
        bench.log(f"relocked {(relock - restart) / bench.beats_per_frame:.2f} superframes after the restart")
        cpr = await bench.apb.read_ok(_NAMES["ZM_REG_CPR_STATUS"])
        mon = await bench.apb.read_ok(_NAMES["ZM_REG_MON_STATUS"])
        bench.log(f"after the relock: CPR_STATUS 0x{cpr:08x}, MON_STATUS 0x{mon:08x}")
        visited = [s for c, s in monitor.changes if restart <= c]
        assert not {SEQ_WAIT, SEQ_CMA} & set(visited), "the restart went through WAIT or CMA"
        order = [SEQ_FRAME, SEQ_FOE, SEQ_CPR, SEQ_DD, SEQ_LOCKED]
        assert [s for s in visited if s in order] == order, f"state path {[state_name(s) for s in visited]}"
        final = await bench.apb.read_ok(regs.REG_CAUSE)
        assert final == cause, f"CAUSE changed to 0x{final:08x} during the relock"

        # check the LLR stream on the superframe grid
        await bench.run_frames(3.3)
        log_foe_steps(bench, monitor, first_clock)
        check_resume(bench, monitor, relock)
        if bench.probe is not None:
            bench.check_boundaries()
        bench.check_decoder(min_frames=3, max_ber=0.0)


@pyuvm.test()
class FrameLossRecovered(RecoveryTest):
    """Training misses on four superframes, with the reset settings: restart at FRAME with cause FRAME, and relock.

    The training symbols that zm_cpr takes as references (lane P-1 of each
    beat) are kept, so the quadrant references stay sound, while the
    training check and the training update of zm_foe see the corruption.
    """

    SEED = SEED_FRAME_LOSS
    CAUSE = CAUSE_FRAME
    IRQ = IRQ_FRAME_LOSS
    IMPAIRED = 4
    PROBE_UNITS = ("foe", "cpr", "demap")

    async def configure(self):
        self.rng = np.random.default_rng(self.SEED + 10)

    def impair(self, frame):
        p = self.bench.p
        corrupt = np.array([k for k in framing.TRN_POS if k % p != p - 1])
        bits = self.rng.integers(0, 2, size=(2, corrupt.size, 2))
        frame.symbols[:, corrupt] = framing.corner(bits[..., 0], bits[..., 1], frame.fmt)


@pyuvm.test()
class PilotEvmRecovered(RecoveryTest):
    """Pilot amplitude errors for one superframe: restart at FRAME with cause EVM, and relock.

    The pilots keep their phase, so zm_cpr finds no slip and zm_foe no phase
    error, and only the EVM check of zm_mon sees the burst.
    """

    SEED = SEED_PILOT_EVM
    CAUSE = CAUSE_EVM
    IRQ = IRQ_LOL
    IMPAIRED = 1

    async def configure(self):
        self.rng = np.random.default_rng(self.SEED + 10)

    def impair(self, frame):
        scale = self.rng.uniform(1.4, 1.8, size=(2, framing.PILOT_POS.size))
        frame.symbols[:, framing.PILOT_POS] *= scale
