"""Stated targets at P=8: accuracy, acquisition over seeded channels and cycle slips."""

import dataclasses

import cocotb
import numpy as np
import pyuvm

from zmdv import boundary, channel, coeffs, float_rx, framing, regs
from zmdv.model import foe
from zmdv.synth import SynthModel

from .bench import TopTest, build_params
from .top_blind import adapt_state, blind_acquire
from .trace import StateTimes, state_name

SEED_ACCURACY = 8101
# the accuracy channel on further seeds
SEEDS_ACCURACY_SPREAD = (8102, 8103, 8104, 7001)
SEEDS_ACQUISITION = tuple(8200 + k for k in range(20))
SEEDS_SLIPS = (8301, 8302, 8303, 8304)
SLIP_SYMBOLS = 1_000_000
# whole output superframes that hold 10^6 symbols
SLIP_WHOLE_FRAMES = -(-SLIP_SYMBOLS // framing.SF_LEN)
# The slip target sets no acquisition time, so the 16 dB runs may take eight superframes to lock.
SLIP_ACQUIRE_FRAMES = 8
# A 16 dB link sits close to the reset pilot EVM limit (18.75 %, about 14.5 dB), and single EVM blocks pass it,
# so the slip runs raise MON_LOL.EVM_MAX to 25 %, as a host would for a link near that limit.
SLIP_MON_LOL = 0x0006_4003
# A 16 dB link also takes the longest phase-search window (CPR_CTRL.HALF 15), because at the reset
# half-length of 8 the search slipped a half turn between two pilots after about 5 x 10^5 symbols.
# With that window the slip score check is turned off (LOCK_SCORE 63), because before DD the blind equalizer
# can leave one polarization slipping on about one reference in five, which holds the score above its reset
# limit although a lock taken there holds.
SLIP_HALF = 15
SLIP_LOCK_SCORE = 63
SLIP_CPR_CTRL = ((regs._DEFAULT["ZM_RST_CPR_CTRL"] & ~(0x3F << regs._DEFAULT["ZM_CPR_LOCK_SCORE"]) & ~0xF)
                 | (SLIP_LOCK_SCORE << regs._DEFAULT["ZM_CPR_LOCK_SCORE"]) | SLIP_HALF)

# The STATUS poll of wait_lock runs every 256 clocks, so it may see LOCKED up to an eighth of a superframe
# after the state net does. The poll waits that much longer, and the state net decides the bound.
LOCK_POLL_SLACK = 0.25

ACCURACY = channel.ChannelConfig(
    snr_db=18.0,
    linewidth_ts=2e-5,
    freq_offset=0.08,
    cd_ps_nm=1000.0,
    dgd=0.25,
    jones_theta=0.4,
    jones_phi=0.2,
    sop_rate=channel.ChannelConfig.sop_rate_from_rad_s(1e6),
)


@pyuvm.test()
class AccuracyTarget(TopTest):
    """16QAM at 18 dB: output SNR within 0.4 dB of the float model and 1.2 dB of the channel."""

    CHANNEL = ACCURACY
    SEED = SEED_ACCURACY
    FORMAT = framing.QAM16
    CLOCKS = 12 * 2048 * 3
    PROBE_UNITS = ("mimo", "adapt", "foe", "cpr", "demap")
    LOCK_FRAMES = 4

    async def body(self):
        bench = self.bench
        tracer = cocotb.start_soon(trace_states(bench))
        times = StateTimes(bench)
        try:
            await blind_acquire(bench, frames=self.LOCK_FRAMES + LOCK_POLL_SLACK)
            readout = cocotb.start_soon(read_frequency(bench))
            await bench.run_frames(2.2)
            reads = await readout
        finally:
            tracer.cancel()
            rows = times.report()
            await adapt_state(bench)
            log_foe_lock(bench)
        locked = [beat for name, _, beat, _, _ in rows if name == "LOCKED"]
        assert locked and locked[0] <= self.LOCK_FRAMES * bench.beats_per_frame, \
            f"LOCKED entered after {self.LOCK_FRAMES} superframes"
        check_frequency(bench, reads)
        bench.check_boundaries()
        dut_snr = bench.output_snr()
        ref_snr = float_accuracy(bench)
        bench.log(f"output SNR X/Y: DUT {dut_snr}, float model {ref_snr}, channel {bench.cfg.snr_db} dB")
        assert dut_snr is not None, "no whole superframe at the cpr output"
        assert np.all(dut_snr >= ref_snr - 0.4), "more than 0.4 dB below the float model"
        assert np.all(dut_snr >= bench.cfg.snr_db - 1.2), "more than 1.2 dB below the channel SNR"


class AccuracySpread(AccuracyTarget):
    """The accuracy channel on another seed.

    The accuracy target sets no acquisition time, so lock may take eight superframes, as in the slip runs.
    """

    PROBE_UNITS = ("foe",)
    LOCK_FRAMES = 8


for _seed in SEEDS_ACCURACY_SPREAD:
    _name = f"AccuracySeed{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (AccuracySpread,), {"SEED": _seed}))


# The accuracy channel without CD at the ADC level of the link settings, on its own fixed seeds. The
# seed draws the static polarization rotation, and its parity the sign of the carrier offset.
SEEDS_ACCURACY_BUILD = (8111, 8112, 8113, 8114)
ACCURACY_MARGIN_DB = 1.2


def build_accuracy_channel(seed):
    rng = np.random.default_rng(seed)
    return dataclasses.replace(
        ACCURACY,
        cd_ps_nm=0.0,
        adc_rms=32.0,
        freq_offset=0.08 if seed % 2 == 0 else -0.08,
        jones_theta=float(rng.uniform(0.0, np.pi)),
        jones_phi=float(rng.uniform(0.0, 2 * np.pi)),
    )


def frame_snr(bench):
    """SNR of the data and of the pilots of the last whole cpr output superframe, per polarization."""
    symbols, beat_index = bench.symbols.symbols()
    starts = [s for s in np.flatnonzero(beat_index == 0) if s + bench.beats_per_frame <= beat_index.size]
    if not starts:
        return None, None
    rx = symbols[:, starts[-1] * bench.p: starts[-1] * bench.p + framing.SF_LEN]
    scores = [abs(np.vdot(f.symbols[0, framing.DATA_POS[:512]], rx[0, framing.DATA_POS[:512]]))
              for f in bench.link.optical.frames]
    sent = bench.link.optical.frames[int(np.argmax(scores))].symbols
    result = []
    for positions in (framing.DATA_POS, framing.PILOT_POS):
        error = np.mean(np.abs(rx[:, positions] - sent[:, positions]) ** 2, axis=1)
        result.append(10 * np.log10(np.mean(np.abs(sent[:, positions]) ** 2, axis=1) / error))
    return result


class AccuracyBuild(TopTest):
    """16QAM at 18 dB on the accuracy channel at any build, blind from reset at the reset settings.

    The run must lock within four superframes, hold LOCKED without a
    restart and reach the channel SNR less 1.2 dB on each polarization in
    the last whole output superframe, 2.2 superframes after the lock.
    """

    FORMAT = framing.QAM16
    PROBE = False
    LOCK_FRAMES = 4
    AFTER_FRAMES = 2.2

    def build_phase(self):
        self.CLOCKS = int((self.LOCK_FRAMES + LOCK_POLL_SLACK + self.AFTER_FRAMES + 1) * framing.SF_LEN * 3
                          // build_params()["P"])
        super().build_phase()

    async def body(self):
        bench = self.bench
        times = StateTimes(bench)
        restarts = cocotb.start_soon(watch_restarts(bench))
        try:
            await blind_acquire(bench, frames=self.LOCK_FRAMES + LOCK_POLL_SLACK)
            await bench.run_frames(self.AFTER_FRAMES)
        finally:
            restarts.cancel()
            rows = times.report()
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        locked = [k for k, row in enumerate(rows) if row[0] == "LOCKED"]
        assert locked, "LOCKED never entered"
        lock_frames = rows[locked[0]][2] / bench.beats_per_frame
        data_db, pilot_db = frame_snr(bench)
        bench.log(f"seed {self.SEED} at P={bench.p}: LOCKED after {lock_frames:.2f} superframes, "
                  f"{len(rows) - locked[0] - 1} state changes after it, CAUSE 0x{cause:08x}; "
                  f"output SNR X/Y {data_db[0]:.2f}/{data_db[1]:.2f} dB, "
                  f"pilot SNR {pilot_db[0]:.2f}/{pilot_db[1]:.2f} dB, channel {bench.cfg.snr_db} dB")
        assert lock_frames <= self.LOCK_FRAMES, f"LOCKED entered after {self.LOCK_FRAMES} superframes"
        assert len(rows) == locked[0] + 1, f"restart after the first LOCKED, CAUSE 0x{cause:08x}"
        assert np.all(data_db >= bench.cfg.snr_db - ACCURACY_MARGIN_DB), \
            f"more than {ACCURACY_MARGIN_DB} dB below the channel SNR"


for _seed in SEEDS_ACCURACY_BUILD:
    _name = f"AccuracyBuild{_seed}"
    globals()[_name] = pyuvm.test()(
        type(_name, (AccuracyBuild,), {"CHANNEL": build_accuracy_channel(_seed), "SEED": _seed}))


# The acquisition target on the accuracy channel at any build, on its own fixed seeds
SEEDS_ACQUISITION_ACCURACY = tuple(8400 + k for k in range(20))
HOLD_FRAMES = 1.0


class AccuracyAcquisition(TopTest):
    """One of the 20 seeded accuracy channels for the acquisition target, blind from reset at the reset settings.

    The run must lock within four superframes and hold LOCKED without a
    restart through the superframe after it, which holds the first EVM
    blocks of LOCKED.
    """

    FORMAT = framing.QAM16
    PROBE = False
    LOCK_FRAMES = 4

    def build_phase(self):
        self.CLOCKS = int((self.LOCK_FRAMES + LOCK_POLL_SLACK + HOLD_FRAMES + 1) * framing.SF_LEN * 3
                          // build_params()["P"])
        super().build_phase()

    async def body(self):
        bench = self.bench
        times = StateTimes(bench)
        restarts = cocotb.start_soon(watch_restarts(bench))
        try:
            await blind_acquire(bench, frames=self.LOCK_FRAMES + LOCK_POLL_SLACK)
            await bench.run_frames(HOLD_FRAMES)
        finally:
            restarts.cancel()
            rows = times.report()
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        locked = [k for k, row in enumerate(rows) if row[0] == "LOCKED"]
        assert locked, "LOCKED never entered"
        lock_frames = rows[locked[0]][2] / bench.beats_per_frame
        bench.log(f"seed {self.SEED} at P={bench.p}: LOCKED after {lock_frames:.2f} superframes, "
                  f"{len(rows) - locked[0] - 1} state changes after it, CAUSE 0x{cause:08x}")
        assert lock_frames <= self.LOCK_FRAMES, f"LOCKED entered after {self.LOCK_FRAMES} superframes"
        assert len(rows) == locked[0] + 1, f"restart after the first LOCKED, CAUSE 0x{cause:08x}"


for _seed in SEEDS_ACQUISITION_ACCURACY:
    _name = f"AcquireAccuracy{_seed}"
    globals()[_name] = pyuvm.test()(
        type(_name, (AccuracyAcquisition,), {"CHANNEL": build_accuracy_channel(_seed), "SEED": _seed}))


# The accuracy and acquisition targets on the whole accuracy channel, 1,000 ps/nm included, from reset.
# The seed draws the polarization rotation, its parity the sign of the carrier offset and its second bit the
# sign of the CD.
SEEDS_RESET_ACCURACY = tuple(8500 + k for k in range(20))
RESET_HOLD_FRAMES = 2.0


def build_accuracy_cd_channel(seed):
    return dataclasses.replace(build_accuracy_channel(seed),
                               cd_ps_nm=ACCURACY.cd_ps_nm if (seed >> 1) % 2 == 0 else -ACCURACY.cd_ps_nm)


class ResetAcquisition(TopTest):
    """One seeded accuracy channel with its CD, acquired blind from reset with every other register at reset.

    The host loads CD bank 1, writes ``SH_CD_BANK`` and ``SH_FORMAT`` and
    commits them for superframe 0 before the first ADC beat, and writes
    ``CTRL`` with the sequencer and adaptation enabled in the first clocks
    of traffic. Superframes count ADC beats from the first beat. The run
    passes when LOCKED is entered within four superframes, held without a
    restart for two superframes more, and the last whole output superframe
    reaches the channel SNR less 1.2 dB and the float receiver less 0.4 dB
    on each polarization.
    """

    FORMAT = framing.QAM16
    PROBE = False
    START_ADC = False
    LOCK_FRAMES = 4

    def build_phase(self):
        self.CLOCKS = int((self.LOCK_FRAMES + RESET_HOLD_FRAMES + 1.5) * framing.SF_LEN * 3 // build_params()["P"])
        super().build_phase()

    async def body(self):
        bench = self.bench
        await bench.check_id()
        await bench.load_cd_bank(1)
        await bench.commit({regs.REG_SH_CD_BANK: 1, regs.REG_SH_FORMAT: bench.fmt}, target=0, wait=False)
        times = StateTimes(bench)
        restarts = cocotb.start_soon(watch_restarts(bench))
        tracer = cocotb.start_soon(trace_states(bench, every=bench.beats_per_frame // 16))
        bench.adc.start()
        await bench.apb.write_ok(regs.REG_CTRL, regs.CTRL_SEQ_EN | regs.CTRL_ADAPT_EN)
        bench.log("ADC beats started, sequencer and adaptation enabled")

        # run to the lock bound, then hold two superframes past the first LOCKED
        limit = self.LOCK_FRAMES * bench.beats_per_frame
        try:
            while bench.adc.beats <= limit and not any(e[2] == regs.SEQ_LOCKED for e in times.entries):
                await bench.clocks(64)
            locked = [e for e in times.entries if e[2] == regs.SEQ_LOCKED]
            end = (locked[0][1] if locked else bench.adc.beats) + RESET_HOLD_FRAMES * bench.beats_per_frame
            await bench.run_frames((end - bench.adc.beats) / bench.beats_per_frame)
        finally:
            restarts.cancel()
            tracer.cancel()
            times.report()
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        entries = times.entries
        first = next((k for k, e in enumerate(entries) if e[2] == regs.SEQ_LOCKED), None)
        for clock, beat, state in entries[1:]:
            bench.log(f"{state_name(state)} at clock {clock}, {beat / bench.beats_per_frame:.2f} superframes")
        assert first is not None, f"LOCKED never entered, CAUSE 0x{cause:08x}"
        lock_frames = entries[first][1] / bench.beats_per_frame
        data_db, _ = frame_snr(bench)
        ref_db = float_accuracy(bench)
        bench.log(f"seed {self.SEED} at P={bench.p}, CD {bench.cfg.cd_ps_nm:+.0f} ps/nm: LOCKED after "
                  f"{lock_frames:.2f} superframes, {len(entries) - first - 1} state changes after it, "
                  f"CAUSE 0x{cause:08x}; output SNR X/Y {data_db[0]:.2f}/{data_db[1]:.2f} dB, "
                  f"float receiver {ref_db[0]:.2f}/{ref_db[1]:.2f} dB, channel {bench.cfg.snr_db} dB")
        assert lock_frames <= self.LOCK_FRAMES, f"LOCKED entered after {self.LOCK_FRAMES} superframes"
        assert len(entries) == first + 1, f"restart after the first LOCKED, CAUSE 0x{cause:08x}"
        assert np.all(data_db >= bench.cfg.snr_db - ACCURACY_MARGIN_DB), \
            f"accuracy: more than {ACCURACY_MARGIN_DB} dB below the channel SNR"
        assert np.all(data_db >= ref_db - 0.4), "accuracy: more than 0.4 dB below the float receiver"


for _seed in SEEDS_RESET_ACCURACY:
    _name = f"ResetAccuracy{_seed}"
    globals()[_name] = pyuvm.test()(
        type(_name, (ResetAcquisition,), {"CHANNEL": build_accuracy_cd_channel(_seed), "SEED": _seed}))


LEVELS = ("sy_found", "fo_coarse_done", "fo_lock", "cp_lock", "tr_lock", "ad_converged")


# Reads of FOE_FREQ and MON_FREQ while LOCKED, one every READ_EVERY clocks over two superframes, and
# their bound from the frequency readout of the zm_mon specification
READ_EVERY = 64
READ_FRAMES = 2
FREQ_READ_BOUND = 2.4e-4


def signed24(word):
    word &= 0xFF_FFFF
    return word - (1 << 24) if word >> 23 else word


async def read_frequency(bench):
    """FOE_FREQ and MON_FREQ in Rs, read over APB while the sequencer is LOCKED."""
    reads = []
    locked = regs.load()["ZM_SEQ_LOCKED"]
    for _ in range(READ_FRAMES * bench.beats_per_frame // READ_EVERY):
        await bench.clocks(READ_EVERY)
        if int(bench.dut.seq_state.value) != locked:
            continue
        foe_word = await bench.apb.read_ok(regs.load()["ZM_REG_FOE_FREQ"])
        mon_word = await bench.apb.read_ok(regs.load()["ZM_REG_MON_FREQ"])
        reads.append((signed24(foe_word) / (1 << 24), signed24(mon_word) / (1 << 24)))
    return reads


def check_frequency(bench, reads):
    """Every single read lies within the stated bound of the carrier offset."""
    assert reads, "no frequency read while LOCKED"
    errors = np.abs(np.array(reads) - bench.cfg.freq_offset)
    bench.log(f"frequency readout: {len(reads)} reads while LOCKED, worst FOE_FREQ {errors[:, 0].max():.2e} Rs, "
              f"worst MON_FREQ {errors[:, 1].max():.2e} Rs, mean {errors.mean():.2e} Rs from the offset "
              f"{bench.cfg.freq_offset:+.5f} Rs")
    assert errors.max() <= FREQ_READ_BOUND, f"a frequency read {errors.max():.2e} Rs from the carrier offset"


async def trace_states(bench, every=256):
    """Log every sequencer state entry and lock level change with the foe frequency word.

    Times count in superframes of ADC beats from the first sample that shows the sequencer out of IDLE.
    """
    dut = bench.dut
    start = None
    last = None
    while True:
        await bench.clocks(every)
        state = int(dut.seq_state.value)
        if start is None:
            if state == 0:
                continue
            start = bench.adc.beats
        levels = tuple(int(getattr(dut, name).value) for name in LEVELS)
        if (state, levels) == last:
            continue
        last = (state, levels)
        word = int(dut.fo_freq.value) & 0xFFFFFF
        freq = (word - (1 << 24) if word >> 23 else word) / (1 << 24)
        flags = " ".join(f"{name} {value}" for name, value in zip(LEVELS, levels))
        frames = (bench.adc.beats - start) / bench.beats_per_frame
        bench.log(f"{frames:.2f} superframes: {state_name(state)}, {flags}, foe frequency {freq:+.5f} Rs")


def log_foe_lock(bench):
    """Replay the probed foe inputs through its model and log the lock count at each state entry.

    The count is not visible at the top level, so the bit-exact model gives it.
    """
    if bench.probe is None or not bench.probe.records:
        bench.log("foe lock count: no probe records")
        return
    model = foe.FoeModel(bench.p)
    state = None
    entries = []
    for clock, rec in enumerate(bench.probe.records):
        if not rec.get(boundary.RESET, 1):
            continue
        rec = dict(rec, _clock=clock)
        model.clock(rec)
        if rec["seq_state"] != state:
            state = rec["seq_state"]
            entries.append(f"{state_name(state)} at clock {clock} (count {model.lock_count})")
    entries.append(f"end at clock {clock} (count {model.lock_count}, flag {model.locked})")
    bench.log("foe lock count at state entries: " + ", ".join(entries))


# A beat at P = 64 is eight times as many symbols as at P = 8, so there the float receiver moves its FIR error
# to RDE and searches the frame after two superframes, and takes decisions from the next superframe, about where
# the RTL enters CPR.
FLOAT_P64_RDE_AFTER = 512
FLOAT_P64_SEARCH_AFTER = 512
FLOAT_P64_FRAMES = 8


def float_accuracy(bench):
    """Output SNR of the blind float receiver on the same channel and seed."""
    cfg = bench.cfg
    rx_cfg = float_rx.RxConfig(p=bench.p, ntaps=bench.ntaps, nphases=bench.nphases, fmt=bench.fmt,
                               cd_ps_nm=cfg.cd_ps_nm, cd_band=coeffs.signal_band(cfg))
    frames = 6
    if bench.p == 64:
        rx_cfg = dataclasses.replace(rx_cfg, rde_after=FLOAT_P64_RDE_AFTER, search_after=FLOAT_P64_SEARCH_AFTER)
        frames = FLOAT_P64_FRAMES
    link = channel.Link(cfg, bench.seed, bench.fmt, SynthModel(0))
    result, blind, _ = float_rx.measure_blind(link, rx_cfg, beats=frames * bench.beats_per_frame, skip_frames=2)
    bench.log(f"float model: SNR {result.snr_db} dB, BER {result.ber:.2e}, tracking from symbol {blind.lock_symbol}")
    # a float run that lost track would make the 0.4 dB comparison meaningless
    assert result.ber < 1e-2, f"the float reference did not track this channel (BER {result.ber:.2e})"
    return result.snr_db


class SeededAcquisition(TopTest):
    """One of the 20 seeded channels for the acquisition target, locking blind within four superframes."""

    FORMAT = framing.QAM16
    CLOCKS = 8 * 2048 * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        times = StateTimes(bench)
        try:
            await blind_acquire(bench, frames=4)
        finally:
            rows = times.report()

        # take the lock time from the state net, because the STATUS poll can see LOCKED a little after the bound
        locked = [beat for name, _, beat, _, _ in rows if name == "LOCKED"]
        assert locked, "LOCKED never entered"
        bench.log(f"seed {self.SEED}: LOCKED after {locked[0] / bench.beats_per_frame:.2f} superframes")
        assert locked[0] <= 4 * bench.beats_per_frame, "LOCKED entered after four superframes"


def seeded_channel(seed):
    rng = np.random.default_rng(seed)
    return channel.ChannelConfig(
        snr_db=18.0,
        linewidth_ts=2e-5,
        freq_offset=float(rng.uniform(-0.2, 0.2)),
        cd_ps_nm=float(rng.uniform(-700.0, 700.0)),
        dgd=float(rng.uniform(0.0, 0.25)),
        jones_theta=float(rng.uniform(0.0, np.pi)),
        jones_phi=float(rng.uniform(0.0, 2 * np.pi)),
        clock_ppm=float(rng.uniform(-50.0, 50.0)),
    )


for _seed in SEEDS_ACQUISITION:
    _name = f"AcquireSeed{_seed}"
    globals()[_name] = pyuvm.test()(
        type(_name, (SeededAcquisition,), {"CHANNEL": seeded_channel(_seed), "SEED": _seed})
    )


async def watch_uncorrectable(bench, clocks):
    """Note the clock of every cp_uncorrectable pulse."""
    net = bench.dut.cp_uncorrectable
    while True:
        await net.value_change
        if int(net.value):
            clocks.append(bench.adc.clocks)
            bench.log(f"uncorrectable slip at clock {bench.adc.clocks}")


async def watch_restarts(bench):
    """Log the loss-of-lock causes of zm_mon and the timing slips at every sequencer state change."""
    dut = bench.dut
    while True:
        await dut.seq_state.value_change
        status = int(dut.mo_status.value)
        bench.log(f"state {state_name(int(dut.seq_state.value))} at clock {bench.adc.clocks}: "
                  f"MON_STATUS LOL_MISS {(status >> 5) & 1} LOL_EVM {(status >> 6) & 1} "
                  f"LOL_SLIP {(status >> 7) & 1} UNCORR {(status >> 16) & 0xFF}, "
                  f"timing slips {int(dut.tr_slip_count.value)}")


class CycleSlips(TopTest):
    """No uncorrected cycle slip in the 10^6 symbols that follow the first LOCKED, at 16 dB.

    A restart, an uncorrectable slip or a data block with a rotated
    constellation within them fails the run.
    """

    CHANNEL = dataclasses.replace(ACCURACY, snr_db=16.0)
    FORMAT = framing.QAM16
    CLOCKS = 2 * (SLIP_SYMBOLS // 8 + (SLIP_ACQUIRE_FRAMES + 2) * 2048) * 3
    PROBE = False

    async def body(self):
        bench = self.bench
        await bench.apb.write_ok(regs._DEFAULT["ZM_REG_MON_LOL"], SLIP_MON_LOL)
        await bench.apb.write_ok(regs._DEFAULT["ZM_REG_CPR_CTRL"], SLIP_CPR_CTRL)
        times = StateTimes(bench)
        halves = []
        watcher = cocotb.start_soon(watch_uncorrectable(bench, halves))
        restarts = cocotb.start_soon(watch_restarts(bench))
        try:
            await blind_acquire(bench, frames=SLIP_ACQUIRE_FRAMES)
            # take the first LOCKED from the state net, because the STATUS poll can miss a short stay
            entries = times.entries
            locked = next(k for k, entry in enumerate(entries) if entry[2] == regs.SEQ_LOCKED)
            first = entries[locked]
            start = max((entries[k][1] for k in range(1, locked + 1) if entries[k - 1][2] == 0 and entries[k][2]),
                        default=entries[0][1])
            bench.log(f"first LOCKED at clock {first[0]}, "
                      f"{(first[1] - start) / bench.beats_per_frame:.2f} superframes")
            # whole output superframes must cover the 10^6 symbols, so run one superframe more and the pipeline
            end = first[1] + (SLIP_WHOLE_FRAMES + 1.3) * bench.beats_per_frame
            while bench.adc.beats < end:
                await bench.clocks(512)
                bench.log(f"beat {bench.adc.beats}, {len(bench.decoder.frames)} output superframes")
        finally:
            watcher.cancel()
            restarts.cancel()
            times.report()
        cause = await bench.apb.read_ok(regs.REG_CAUSE)
        status = await bench.apb.read_ok(regs._DEFAULT["ZM_REG_CPR_STATUS"])
        left = [entry for entry in times.entries if entry[0] > first[0]]
        late = [clock for clock in halves if clock >= first[0]]
        bench.log(f"after the first LOCKED: {len(left)} state changes, {len(late)} uncorrectable slips; "
                  f"CAUSE 0x{cause:08x}, CPR_STATUS slips {(status >> 8) & 0xFF}, uncorrectable {(status >> 16) & 0xFF}")
        assert not left, f"restart after the first LOCKED, CAUSE 0x{cause:08x}"
        assert not late, f"uncorrectable slips after the first LOCKED at clocks {late}"
        bench.check_decoder(min_frames=SLIP_WHOLE_FRAMES)
        worst = self.worst_block_error()
        bench.log(f"worst data block symbol error ratio {worst:.3f}")
        assert worst < 0.25, "a block with a rotated constellation left the receiver"

    def worst_block_error(self):
        """Largest fraction of wrong hard decisions in any 63-symbol data block."""
        bench = self.bench
        worst = 0.0
        for index, frame in enumerate(bench.decoder.frames):
            if frame["beats"] != bench.beats_per_frame:
                continue
            sent, _ = bench.decoder.compare(bench.link.optical.frames, index)
            llrs = bench.decoder.frame_llrs(index)
            nbits = framing.bits_per_symbol(frame["format"])
            hard = (llrs[:, :, :nbits] < 0).astype(np.uint8)
            truth = bench.link.optical.frames[sent].bits[:, :, :nbits]
            wrong = np.any(hard != truth, axis=2)
            blocks = wrong[:, framing.TRN_LEN:].reshape(2, -1, framing.BLK_LEN)[:, :, 1:]
            worst = max(worst, float(blocks.mean(axis=2).max()))
        return worst


for _seed in SEEDS_SLIPS:
    _name = f"CycleSlipsSeed{_seed}"
    globals()[_name] = pyuvm.test()(type(_name, (CycleSlips,), {"SEED": _seed}))
