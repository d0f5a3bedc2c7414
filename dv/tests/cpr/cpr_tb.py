"""zm_cpr against the float phase search and the transmitted symbols."""

import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from zmdv.model import frame, fxp
from zmdv.sim import params_from_env

from cpr.stim import Stream, decide, float_bps, unpack

SEQ_CPR = 5
SEQ_LOCKED = 8
SEQ_FRAME = 3


def geometry(p, nphases):
    """Look-ahead beats, hold beats and back-to-back latency of the unit."""
    look = (15 + p) // p
    hold = 128 // p
    prefix = (int(math.log2(p)) + 1) // 2
    argmin = (int(math.log2(nphases)) + 1) // 2
    return look, hold, 16 + prefix + argmin + look + hold


def quadrant(i_value, q_value):
    """Quadrant number of a point from its sign bits."""
    si, sq = int(i_value < 0), int(q_value < 0)
    return (sq << 1) | (si ^ sq)


class CprBench:
    """Drives a stream into zm_cpr and records both outputs."""

    def __init__(self, dut, stream, *, half=8, lock_refs=2, lock_score=24, no_corr=0, gap=0.2, seed=1):
        self.dut = dut
        self.params = params_from_env()
        self.p = self.params["P"]
        self.nphases = self.params["NPHASES"]
        self.stream = stream
        self.ctrl = (half & 0xF) | ((lock_refs & 0xF) << 8) | ((no_corr & 1) << 16) | ((lock_score & 0x3F) << 24)
        self.gap = gap
        self.rng = random.Random(seed)
        self.out = []
        self.pre = []
        self.in_cycle = {}
        self.out_cycle = []
        self.cycle = 0
        self.quad_sent = 0
        self.first_quad = None
        self.model = None
        self.inputs = {}
        self.locks = []
        self.lock_cycles = []

    def set(self, name, value):
        """Drive an input and remember it for the model."""
        getattr(self.dut, name).value = value
        self.inputs[name] = int(value)
        self.state = SEQ_LOCKED

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.set("fo_valid", 0)
        for name in ("fo_xi", "fo_xq", "fo_yi", "fo_yq", "fo_tag"):
            self.set(name, 0)
        self.set("cm_pend_format", self.stream.fmt)
        self.set("cm_pend_nphase", self.nphases)
        self.set("sy_quad_x", 0)
        self.set("sy_quad_y", 0)
        self.set("sy_quad_valid", 0)
        self.set("cfg_cpr_ctrl", self.ctrl)
        self.set("seq_state", self.state)
        self.set("seq_clear", 0)
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def sample(self):
        dut = self.dut
        p = self.p
        lock = int(dut.cp_lock.value)
        if not self.locks or self.locks[-1] != lock:
            self.locks.append(lock)
            self.lock_cycles.append(self.cycle)
        if int(dut.cp_valid.value):
            raw = {f"cp_{bus}": int(getattr(dut, f"cp_{bus}").value) for bus in ("xi", "xq", "yi", "yq")}
            raw["cp_tag"] = int(dut.cp_tag.value)
            self.out.append(
                [unpack(raw["cp_xi"], p), unpack(raw["cp_xq"], p),
                 unpack(raw["cp_yi"], p), unpack(raw["cp_yq"], p), raw["cp_tag"], raw]
            )
            self.out_cycle.append(self.cycle)
        if int(dut.cp_pre_valid.value):
            self.pre.append(
                [unpack(dut.cp_pre_phase_x.value, p, 10) & 1023,
                 unpack(dut.cp_pre_phase_y.value, p, 10) & 1023]
            )

    def emulate_sync(self):
        """Report the quadrant of the first training beat seen unresolved."""
        dut = self.dut
        self.set("sy_quad_valid", 0)
        if not self.out or not int(dut.cp_valid.value):
            return
        status = int(dut.cp_status.value)
        tag = frame.Tag.decode(self.out[-1][4], self.p)
        if tag.trn and not (status >> 1) & 1 and self.quad_sent < len(self.out):
            xi, xq, yi, yq = self.out[-1][:4]
            ref_x = quadrant(-1 if tag.ref_x & 1 else 1, -1 if tag.ref_x & 2 else 1)
            ref_y = quadrant(-1 if tag.ref_y & 1 else 1, -1 if tag.ref_y & 2 else 1)
            self.set("sy_quad_x", (quadrant(xi[0], xq[0]) - ref_x) % 4)
            self.set("sy_quad_y", (quadrant(yi[0], yq[0]) - ref_y) % 4)
            self.set("sy_quad_valid", 1)
            self.quad_sent = len(self.out) + 4 * (64 // self.p) + 8
            if self.first_quad is None:
                self.first_quad = len(self.out) + 2

    async def run(self, hooks=None):
        """Send every beat of the stream, then let the pipeline drain."""
        dut = self.dut
        stream = self.stream
        b = 0
        idle = 0
        hooks = hooks or {}
        look, hold, latency = geometry(self.p, self.nphases)
        while b < stream.beats or idle < latency + 8:
            # drive first, so a run started on the release of reset sends at once
            if self.cycle in hooks:
                await hooks[self.cycle](self)
            send = b < stream.beats and self.rng.random() >= self.gap
            if send:
                fmt, count = stream.pend(b)
                if fmt is not None:
                    self.set("cm_pend_format", fmt)
                if count is not None:
                    self.set("cm_pend_nphase", count)
                xi, xq, yi, yq, tag = stream.beat(b)
                self.set("fo_xi", xi)
                self.set("fo_xq", xq)
                self.set("fo_yi", yi)
                self.set("fo_yq", yq)
                self.set("fo_tag", tag)
                self.set("fo_valid", 1)
                self.in_cycle[b] = self.cycle
                b += 1
                idle = 0
            else:
                self.set("fo_valid", 0)
                if b >= stream.beats:
                    idle += 1
            if self.model is not None:
                self.model.clock(dict(self.inputs))
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            self.emulate_sync()
        self.set("fo_valid", 0)
        dut._log.info(f"sent {b} beats, received {len(self.out)} beats in {self.cycle} clocks")

    def symbols(self, first=0):
        """Output symbols of beats first.. as complex arrays per polarization."""
        rows = self.out[first:]
        x = np.concatenate([r[0] for r in rows]) + 1j * np.concatenate([r[1] for r in rows])
        y = np.concatenate([r[2] for r in rows]) + 1j * np.concatenate([r[3] for r in rows])
        return x, y


def check_tags(bench):
    """Every beat but the held tail leaves, with its tags, in order."""
    look, hold, _ = geometry(bench.p, bench.nphases)
    want = bench.stream.tags[: bench.stream.beats - look - hold]
    got = [row[4] for row in bench.out]
    assert len(got) == len(want), f"{len(got)} output beats for {len(want)} expected"
    for k, (g, w) in enumerate(zip(got, want)):
        assert g == w, f"tag of output beat {k} differs: {g:#x} against {w:#x}"


def symbol_errors(bench, first_beat, exclude=()):
    """Decision errors of the output against the transmitted symbols."""
    p = bench.p
    stream = bench.stream
    x, y = bench.symbols(first_beat)
    start = first_beat * p
    fmts = np.repeat(stream.beat_fmt, p)[start:start + x.size]
    keep = np.ones(x.size, dtype=bool)
    for lo, hi in exclude:
        keep[max(lo - start, 0):max(hi - start, 0)] = False
    errors = 0
    positions = []
    for pol, values in (("x", x), ("y", y)):
        di, dq = decide(values.real, values.imag, fmts)
        tx = stream.tx[pol][start:start + x.size]
        wrong = ((di != tx[:, 0]) | (dq != tx[:, 1])) & keep
        errors += int(np.sum(wrong))
        positions += list(np.nonzero(wrong)[0][:5] + start)
    return errors, int(np.sum(keep)) * 2, positions


def lock_beat(bench):
    """First output beat that the applied quadrant reaches.

    Up to two beats are past the hold when the report arrives: one in the
    output register and one leaving on the edge that records the report.
    """
    assert bench.quad_sent, "no training beat reached the output to resolve the quadrant"
    return bench.quad_sent - 4 * (64 // bench.p) - 8 + 2


@cocotb.test()
async def steady_tracking(dut):
    """16QAM at 20 dB with phase noise and gaps: decisions and the float search."""
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    beats = 8192 // p + look + hold
    stream = Stream(p=p, beats=beats, start=16384 - 2048, snr_db=20.0, offset_deg=200.0, seed=11)
    bench = CprBench(dut, stream, gap=0.25, seed=5)
    await bench.start()
    await bench.run()
    check_tags(bench)
    assert int(dut.cp_lock.value) == 1, "not locked at the end"
    first = lock_beat(bench)
    errors, total, where = symbol_errors(bench, first)
    dut._log.info(f"{errors} symbol errors in {total} after lock (first at {where})")
    assert errors <= 2, f"{errors} symbol errors after lock, first at {where}"
    status = int(dut.cp_status.value)
    assert (status >> 8) & 0xFF == 0, f"{(status >> 8) & 0xFF} slips counted without a step"

    # fine phase of the search against the float reference
    n = len(bench.pre) * p
    fmts = np.repeat(stream.beat_fmt, p)[:n]
    counts = np.full(n, nphases)
    agree = []
    for k, pol in enumerate(("x", "y")):
        est = float_bps(stream.rx[pol][0][:n], stream.rx[pol][1][:n], fmts, counts, nphases, 8)
        want = np.round(np.mod(est, np.pi / 2) / (np.pi / 2) * nphases).astype(int) % nphases
        got = (np.concatenate([row[k] for row in bench.pre]) % 256) // (256 // nphases)
        distance = np.minimum((got - want) % nphases, (want - got) % nphases)
        agree.append(np.mean(distance == 0))
        assert np.mean(distance <= 1) >= 0.995, f"{pol}: search differs from float by more than one step"
    dut._log.info(f"exact agreement with the float search: x {agree[0]:.4f}, y {agree[1]:.4f}")
    # the unit quantizes the distances, so near ties can fall one step apart
    assert min(agree) >= 0.85, "the search agrees with the float reference too rarely"


@cocotb.test()
async def latency_back_to_back(dut):
    """Every beat leaves after the stated latency when beats are back to back."""
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, latency = geometry(p, nphases)
    stream = Stream(p=p, beats=64 + look + hold, snr_db=25.0, seed=3)
    bench = CprBench(dut, stream, gap=0.0)
    await bench.start()
    await bench.run()
    check_tags(bench)
    # a beat driven in clock c is seen at the end of clock c + latency
    for k, cycle in enumerate(bench.out_cycle):
        assert cycle - 1 - bench.in_cycle[k] == latency, (
            f"beat {k}: latency {cycle - 1 - bench.in_cycle[k]}, expected {latency}"
        )
    dut._log.info(f"{len(bench.out_cycle)} beats left after {latency} clocks")


async def slip_run(dut, no_corr):
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    # One step every third block, on the pilot or next to it, then at 16,330
    # and inside the training after the next one. The last two lie in
    # different training intervals, because two slips that cancel inside
    # one interval give no reference error.
    steps = {}
    for m in range(24):
        symbol = 16384 + 64 + 64 * (6 + 3 * m) + (0, -1, 1, 32)[m % 4]
        steps[symbol - start] = 50.0 if m % 2 == 0 else -50.0
    steps[2 * 16384 - 54 - start] = 50.0
    steps[3 * 16384 + 30 - start] = -50.0
    beats = (3 * 16384 + 512 - start) // p + look + hold
    stream = Stream(p=p, beats=beats, start=start, snr_db=24.0, offset_deg=10.0,
                    linewidth=0.0, steps=steps, seed=21)
    bench = CprBench(dut, stream, gap=0.2, seed=8, no_corr=no_corr)
    await bench.start()
    await bench.run()
    check_tags(bench)
    margin = 4 + 2
    exclude = [(k - margin, k + margin + 1) for k in steps]
    # without correction the lock falls at the first half-turn error, so
    # count from the first quadrant report
    first = bench.first_quad if no_corr else lock_beat(bench)
    assert min(steps) > (first + 2 * hold) * p, "a step falls before the lock"
    errors, total, where = symbol_errors(bench, first, exclude)
    status = int(dut.cp_status.value)
    slips = (status >> 8) & 0xFF
    dut._log.info(f"{len(steps)} steps, {slips} slips counted, {errors} errors in {total} symbols")
    return errors, slips, len(steps), where, status


@cocotb.test()
async def slips_corrected(dut):
    """Forced quarter-turn slips at block boundaries, at 16,330 and on a training."""
    errors, slips, count, where, status = await slip_run(dut, no_corr=0)
    assert errors == 0, f"{errors} uncorrected symbols, first at {where}"
    # a step turns into a slip unless the search passes through an in-between phase
    assert count <= slips <= 2 * count, f"{slips} slips counted for {count} steps"
    assert int(dut.cp_lock.value) == 1, "lock lost"
    assert (status >> 16) & 0xFF == 0, "uncorrectable errors counted"


@cocotb.test()
async def slips_without_correction(dut):
    """With correction disabled the same slips leave rotated symbols."""
    errors, slips, count, _, _ = await slip_run(dut, no_corr=1)
    assert slips >= count, f"only {slips} quarter-turn errors seen for {count} steps"
    assert errors > 1000, f"only {errors} symbol errors without correction"


@cocotb.test()
async def commit_count_and_format(dut):
    """Token beats change the test-phase count both ways and the format, with no error."""
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    sf = 16384 // p
    first_token = (16384 - start) // p
    formats = {first_token + sf // 4: frame.FMT_QPSK, first_token + sf // 2: frame.FMT_16QAM}
    counts = {first_token: 16, first_token + sf // 8: nphases, first_token + 3 * sf // 8: 16,
              first_token + 5 * sf // 8: nphases}
    beats = first_token + 3 * sf // 4 + look + hold
    stream = Stream(p=p, beats=beats, start=start, snr_db=22.0, offset_deg=30.0,
                    formats=formats, counts=counts, seed=31)
    bench = CprBench(dut, stream, gap=0.2, seed=9)
    await bench.start()
    await bench.run()
    check_tags(bench)
    assert int(dut.cp_lock.value) == 1, "lock lost"
    errors, total, where = symbol_errors(bench, lock_beat(bench))
    dut._log.info(f"{errors} errors in {total} symbols across {len(formats) + len(counts)} commits")
    assert errors == 0, f"{errors} symbol errors around the commits, first at {where}"


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with beats held inside and valid driven, then a beat in the first clock after it."""
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    cut = 1024 // p + 64
    first = Stream(p=p, beats=cut, start=start, snr_db=22.0, offset_deg=-25.0, seed=41)
    bench = CprBench(dut, first, gap=0.1, seed=2)
    await bench.start()
    await bench.run()
    check_tags(bench)
    assert int(dut.cp_lock.value) == 1, "not locked before the reset"

    # reset with the held beats inside and valid high at the input
    bench.set("fo_valid", 1)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.cp_valid.value) == 0, "output valid in reset"
    assert int(dut.cp_lock.value) == 0, "lock held in reset"
    assert int(dut.cp_status.value) == 0, "status not cleared by reset"
    before = len(bench.out)

    # the next stream starts in the first clock after the release
    dut.rst_n.value = 1
    bench.stream = Stream(p=p, beats=2 * 2048 // p + look + hold, start=16384 - 512,
                          snr_db=22.0, offset_deg=-25.0, seed=42)
    bench.quad_sent = 0
    bench.out = []
    bench.pre = []
    bench.in_cycle = {}
    bench.out_cycle = []
    bench.cycle = 0
    await bench.run()
    assert bench.in_cycle[0] == 0, "first beat after the reset was not sent at once"
    check_tags(bench)
    errors, total, where = symbol_errors(bench, lock_beat(bench))
    dut._log.info(f"{before} beats before the reset, {len(bench.out)} after, {errors} errors in {total}")
    assert int(dut.cp_lock.value) == 1, "not locked again after the reset"
    assert errors == 0, f"{errors} symbol errors after the reset, first at {where}"


@cocotb.test()
async def bitexact_model(dut):
    """Output beats and lock changes against the bit-exact transaction model."""
    from zmdv.model.base import compare_event
    from zmdv.model.cpr import CprModel

    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    first_token = 1024 // p + 16384 // p // 16
    stream = Stream(p=p, beats=first_token + 4096 // p + look + hold, start=start, snr_db=20.0,
                    offset_deg=130.0, counts={first_token: 16}, seed=51)
    bench = CprBench(dut, stream, gap=0.25, seed=12)
    bench.model = CprModel(p, nphases=nphases)
    await bench.start()
    await bench.run()
    check_tags(bench)
    expected = bench.model.expect["stream"]
    assert len(expected) >= len(bench.out), f"model gave {len(expected)} beats, unit {len(bench.out)}"
    compared = 0
    for k, row in enumerate(bench.out):
        if expected[k].get("_skip"):
            continue
        diff = compare_event(expected[k], bench.model.observe("stream", row[5]))
        assert diff is None, f"output beat {k} differs from the model: {diff}"
        compared += 1
    want_locks = [0] + [event["lock"] for event in bench.model.expect["lock"] if event["lock"]]
    assert bench.locks[:2] == want_locks[:2], f"lock changes {bench.locks}, model {want_locks}"
    dut._log.info(f"{compared} beats equal to the model, lock changes {bench.locks}")


@cocotb.test()
async def slips_model(dut):
    """Quarter-turn slips at 18 dB, where the estimate turns gradually across the window, against the model."""
    from zmdv.model.base import compare_event
    from zmdv.model.cpr import CprModel

    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    steps = {}
    for m in range(12):
        symbol = 16384 + 64 + 64 * (6 + 3 * m) + (0, -1, 1, 32)[m % 4]
        steps[symbol - start] = 50.0 if m % 2 == 0 else -50.0
    stream = Stream(p=p, beats=(16384 + 64 * 48 - start) // p + look + hold, start=start, snr_db=18.0,
                    offset_deg=10.0, linewidth=0.0, steps=steps, seed=23, fmt=frame.FMT_QPSK)
    bench = CprBench(dut, stream, gap=0.2, seed=9)
    bench.model = CprModel(p, nphases=nphases)
    await bench.start()
    await bench.run()
    expected = bench.model.expect["stream"]
    assert len(expected) >= len(bench.out), f"model gave {len(expected)} beats, unit {len(bench.out)}"
    compared = 0
    for k, row in enumerate(bench.out):
        if expected[k].get("_skip"):
            continue
        diff = compare_event(expected[k], bench.model.observe("stream", row[5]))
        assert diff is None, f"output beat {k} differs from the model: {diff}"
        compared += 1
    slips = (int(dut.cp_status.value) >> 8) & 0xFF
    dut._log.info(f"{compared} beats equal to the model, {slips} slips corrected for {len(steps)} steps")
    assert slips == bench.model.slips, f"{slips} slips counted, model {bench.model.slips}"
    assert slips >= len(steps) // 2, f"only {slips} slips for {len(steps)} steps"


@cocotb.test()
async def corrupted_training_model(dut):
    """A training of random corners while locked turns no symbol and counts nothing, against the model."""
    from zmdv.model.base import compare_event
    from zmdv.model.cpr import CprModel

    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    stream = Stream(p=p, beats=(2 * 16384 + 64 * 16 - start) // p + look + hold, start=start, snr_db=24.0,
                    offset_deg=10.0, linewidth=0.0, seed=31, fmt=frame.FMT_QPSK, corrupt=(2,))
    bench = CprBench(dut, stream, gap=0.2, seed=10)
    bench.model = CprModel(p, nphases=nphases)
    await bench.start()
    await bench.run()
    check_tags(bench)

    spoilt = 2 * 16384 - start
    dut._log.info(f"training of random corners at input symbol {spoilt}")

    expected = bench.model.expect["stream"]
    assert len(expected) >= len(bench.out), f"model gave {len(expected)} beats, unit {len(bench.out)}"
    compared = 0
    for k, row in enumerate(bench.out):
        if expected[k].get("_skip"):
            continue
        diff = compare_event(expected[k], bench.model.observe("stream", row[5]))
        assert diff is None, f"output beat {k} differs from the model: {diff}"
        compared += 1
    status = int(dut.cp_status.value)
    slips = (status >> 8) & 0xFF
    uncorr = (status >> 16) & 0xFF
    dut._log.info(f"{compared} beats equal to the model, locks {bench.locks}, slips {slips}, uncorrectable {uncorr}")
    assert bench.locks == [0, 1], f"lock changes {bench.locks}"
    assert slips == bench.model.slips == 0, f"{slips} slips counted, model {bench.model.slips}"
    assert uncorr == bench.model.uncorr == 0, f"{uncorr} uncorrectable errors, model {bench.model.uncorr}"
    assert not bench.model.expect["uncorrectable"], "the model pulsed cp_uncorrectable"

    # every symbol from the lock on is right, on both sides of the training and in it
    first = lock_beat(bench)
    assert spoilt // p > first + 2 * hold, "the corrupted training falls before the lock"
    errors, total, where = symbol_errors(bench, first)
    dut._log.info(f"{errors} errors in {total} symbols around the training")
    assert errors == 0, f"{errors} wrong symbols around the corrupted training, first at {where}"


@cocotb.test()
async def corrupted_trainings_keep_data(dut):
    """Three trainings of random corners in a row while locked, every symbol checked against the sent one."""
    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 1024
    spoilt = (2, 3, 4)
    stream = Stream(p=p, beats=(4 * 16384 + 1024 - start) // p + look + hold, start=start, snr_db=24.0,
                    offset_deg=-35.0, seed=33, fmt=frame.FMT_QPSK, corrupt=spoilt)
    bench = CprBench(dut, stream, gap=0.2, seed=15)
    await bench.start()
    await bench.run()
    check_tags(bench)
    first = lock_beat(bench)
    assert (spoilt[0] * 16384 - start) // p > first + 2 * hold, "the first corrupted training falls before the lock"

    # the data after the last pilot before each training, the training and the block after it
    status = int(dut.cp_status.value)
    assert bench.locks == [0, 1], f"lock changes {bench.locks}"
    assert (status >> 8) & 0xFF == 0, f"{(status >> 8) & 0xFF} slips counted"
    assert (status >> 16) & 0xFF == 0, f"{(status >> 16) & 0xFF} uncorrectable errors counted"
    for sf in spoilt:
        training = sf * 16384 - start
        errors, total, where = symbol_errors(bench, first, exclude=[(0, training - 64), (training + 128, 1 << 30)])
        dut._log.info(f"superframe {sf}: {errors} errors in {total} symbols from the last pilot before "
                      f"its training to the end of its first block")
        assert errors == 0, f"superframe {sf}: {errors} wrong symbols next to the corrupted training, first at {where}"
    errors, total, where = symbol_errors(bench, first)
    dut._log.info(f"{errors} errors in {total} symbols from the lock on")
    assert errors == 0, f"{errors} wrong symbols from the lock on, first at {where}"


@cocotb.test()
async def states_and_clear_model(dut):
    """Leaving the reference states, a clear and a second lock, against the model."""
    from zmdv.model.base import compare_event
    from zmdv.model.cpr import CprModel

    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 512
    beats = (16384 + 1024) // p + look + hold
    stream = Stream(p=p, beats=beats, start=start, snr_db=20.0, offset_deg=-70.0, seed=61)
    bench = CprBench(dut, stream, gap=0.2, seed=13)
    bench.model = CprModel(p, nphases=nphases)
    bench.state = SEQ_CPR

    # drop to frame search in mid-superframe, clear, then return
    middle = int(1.25 * (512 + 8192) // p)

    async def to_frame(b):
        b.set("seq_state", SEQ_FRAME)

    async def clear_on(b):
        b.set("seq_clear", 1)

    async def clear_off(b):
        b.set("seq_clear", 0)
        b.set("seq_state", SEQ_CPR)

    async def to_locked(b):
        b.set("seq_state", SEQ_LOCKED)

    hooks = {middle: to_frame, middle + 40: clear_on, middle + 41: clear_off,
             middle + 200: to_locked}
    await bench.start()
    await bench.run(hooks)
    check_tags(bench)
    # the model restarts its loops by input beat and the unit by pipeline
    # stage, so beats after the clear are checked against the sent symbols
    expected = bench.model.expect["stream"]
    skipped = [k for k in range(len(bench.out)) if expected[k].get("_skip")]
    assert skipped, "the model saw no clear"
    for k in range(skipped[0]):
        diff = compare_event(expected[k], bench.model.observe("stream", bench.out[k][5]))
        assert diff is None, f"output beat {k} differs from the model: {diff}"
    assert bench.locks == [0, 1, 0, 1], f"lock changes {bench.locks}"
    errors, total, where = symbol_errors(bench, lock_beat(bench))
    assert lock_beat(bench) > skipped[-1], "no second quadrant report after the clear"
    assert errors == 0, f"{errors} symbol errors after the second lock, first at {where}"
    dut._log.info(f"{skipped[0]} beats equal to the model before the clear, "
                  f"{errors} errors in {total} symbols after the second lock")


@cocotb.test()
async def lock_after_steady_references(dut):
    """Quarter-turn flips before the training hold the lock back until the slip scores have decayed."""
    from zmdv.model.base import compare_event
    from zmdv.model.cpr import CprModel, SCORE_MAX

    params = params_from_env()
    p, nphases = params["P"], params["NPHASES"]
    look, hold, _ = geometry(p, nphases)
    start = 16384 - 4096
    # a whole quarter turn back and forth in the middle of every other block
    # before the training, which the search cannot see and the references can
    flips = 12
    steps = {16384 - 64 * (2 * m + 2) + 32 - start: 90.0 if m % 2 == 0 else -90.0 for m in range(flips)}
    stream = Stream(p=p, beats=(4096 + 64 * 64) // p + look + hold, start=start, snr_db=22.0,
                    offset_deg=20.0, linewidth=0.0, steps=steps, seed=71)
    bench = CprBench(dut, stream, gap=0.2, seed=14)
    bench.model = CprModel(p, nphases=nphases)
    model_locks = []
    set_lock = bench.model.set_lock

    def record_lock(value):
        if value != bench.model.lock:
            model_locks.append((value, bench.cycle))
        set_lock(value)

    bench.model.set_lock = record_lock
    await bench.start()
    await bench.run()
    check_tags(bench)
    expected = bench.model.expect["stream"]
    for k, row in enumerate(bench.out):
        diff = compare_event(expected[k], bench.model.observe("stream", row[5]))
        assert diff is None, f"output beat {k} differs from the model: {diff}"
    rises = [cycle for value, cycle in zip(bench.locks, bench.lock_cycles) if value]
    model_rises = [cycle for value, cycle in model_locks if value]
    assert bench.locks == [0, 1], f"lock changes {bench.locks}"
    assert len(model_rises) == 1 and rises[0] == model_rises[0] + 1, \
        f"lock at clock {rises}, model {model_rises}"

    # the score stands near its ceiling at the training and falls by one per reference
    taken = max(b for b, cycle in bench.in_cycle.items() if cycle <= rises[0])
    blocks = (taken - (16384 - start) // p) * p // 64
    dut._log.info(f"{flips} flips, lock {blocks} blocks after the training, score ceiling {SCORE_MAX}")
    assert blocks >= SCORE_MAX - 24 - flips, f"locked {blocks} blocks after the training"
    errors, total, where = symbol_errors(bench, len(bench.out) - (64 * 8) // p)
    assert errors == 0, f"{errors} symbol errors after the lock, first at {where}"
