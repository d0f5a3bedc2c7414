"""zm_adapt update rules, leakage, centering, re-seed and loop latencies against the bit-exact model."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from zmdv import regs
from zmdv.model import adapt, fxp
from zmdv.sim import params_from_env

CONST = regs._DEFAULT
ADAPT_EN = 1 << CONST["ZM_CTRL_ADAPT_EN"]
FIR_EN = 1 << CONST["ZM_ADAPT_FIR_EN"]
TRK_EN = 1 << CONST["ZM_ADAPT_TRK_EN"]
ROT_EN = 1 << CONST["ZM_ADAPT_ROT_EN"]
CENTER_EN = 1 << CONST["ZM_ADAPT_CENTER_EN"]
BLOCK_LSB = CONST["ZM_ADAPT_BLOCK"]
LEAK_LSB = CONST["ZM_ADAPT_LEAK"]
RST_MU = CONST["ZM_RST_MU"]
RST_THR = CONST["ZM_RST_ADAPT_THR"]
MU_CMA = (RST_MU >> CONST["ZM_MU_CMA"]) & 15
MU_DD = (RST_MU >> CONST["ZM_MU_DD"]) & 15
MU_TRK = (RST_MU >> CONST["ZM_MU_TRK"]) & 15
TAG_TRN = CONST["ZM_TAG_TRN"]
TAG_PLT = CONST["ZM_TAG_PLT"]
TAG_REFX = 36
SEQ_CMA, SEQ_DD = adapt.SEQ_CMA, adapt.SEQ_DD

BLIND_LOAD = 14
DECISION_LOAD = 15
TRACKER_LOAD = 9
ROTATION_LOAD = 16
REGRESSOR_LEAD = 12


def pack(values, width):
    return int(fxp.pack(np.asarray(values, dtype=np.int64).ravel(), width))


class Unit:
    """Drives zm_adapt one clock at a time and records every load strobe."""

    def __init__(self, dut):
        self.dut = dut
        params = params_from_env()
        self.p, self.ntaps = params["P"], params["NTAPS"]
        self.lanes = min(self.p, 16)
        self.lanes_log2 = self.lanes.bit_length() - 1
        self.step_log2 = adapt.step_log2(self.lanes_log2)
        # extra shift of the tracker and rotation steps below eight lanes
        self.slow = self.step_log2 - self.lanes_log2
        self.centre = (self.ntaps - 1) // 2
        self.rng = np.random.default_rng(5101)
        self.clock = 0
        self.schedule = {}
        self.loads = []
        self.static = {}

    def log(self, message):
        self.dut._log.info(message)

    async def start(self, ctrl=ADAPT_EN, adapt_ctrl=0, state=SEQ_CMA):
        dut = self.dut
        self.static = {"cfg_ctrl": ctrl, "cfg_adapt_ctrl": adapt_ctrl, "cfg_adapt_thr": RST_THR,
                       "seq_state": state, "cm_pend_taps": self.ntaps, "cm_pend_mu": RST_MU,
                       "cm_pend_format": 0}
        self.idle()
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def idle(self):
        dut = self.dut
        for name in ("mi_valid", "mi_reg_valid", "fo_valid", "cp_pre_valid", "seq_clear", "seq_reseed",
                     "sy_swap_req", "sy_yshift_req", "ad_win_req", "ad_win_we"):
            getattr(dut, name).value = 0
        for name, value in self.static.items():
            getattr(dut, name).value = value

    def at(self, clock, **signals):
        self.schedule.setdefault(clock, {}).update(signals)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.record()
            self.idle()
            for name, value in self.schedule.pop(self.clock, {}).items():
                getattr(dut, name).value = value
            self.clock += 1

    def record(self):
        dut = self.dut
        for name in ("taps", "trk", "rot"):
            if int(getattr(dut, f"ad_{name}_load").value):
                count = 4 * self.ntaps if name == "taps" else 4
                re = fxp.unpack(int(getattr(dut, f"ad_{name}_re").value), count, 16)
                im = fxp.unpack(int(getattr(dut, f"ad_{name}_im").value), count, 16)
                mark = int(dut.ad_taps_mark.value) if name == "taps" else 0
                self.loads.append((self.clock, name, re, im, mark))

    async def wait_until(self, clock):
        while self.clock < clock:
            await FallingEdge(self.dut.clk)

    def symbols(self, scale=700):
        return [self.rng.integers(-scale, scale + 1, self.p) for _ in range(4)]

    def regressors(self, scale=900):
        """Regressors cut from one sample line per part, r(k, n) = line[2k + NTAPS - 1 - n], as zm_mimo exports them."""
        index = 2 * np.arange(self.lanes)[:, None] + self.ntaps - 1 - np.arange(self.ntaps)[None, :]
        out = []
        for _ in range(4):
            line = self.rng.integers(-scale, scale + 1, 2 * self.lanes + self.ntaps)
            out.append(line[index])
        return out

    def beat(self, clock, symbols, regs4, tag=0):
        """A mimo output beat in clock, with its regressors REGRESSOR_LEAD clocks before."""
        self.at(clock - REGRESSOR_LEAD, mi_reg_valid=1, mi_reg_xi=pack(regs4[0], 12), mi_reg_xq=pack(regs4[1], 12),
                mi_reg_yi=pack(regs4[2], 12), mi_reg_yq=pack(regs4[3], 12))
        self.at(clock, mi_valid=1, mi_xi=pack(symbols[0], 12), mi_xq=pack(symbols[1], 12),
                mi_yi=pack(symbols[2], 12), mi_yq=pack(symbols[3], 12), mi_tag=tag)

    def reset_accumulators(self):
        re = np.zeros((4, self.ntaps), dtype=np.int64)
        re[0, self.centre] = re[3, self.centre] = fxp.TAP_ONE << 8
        return re, np.zeros_like(re)

    def loads_of(self, name):
        return [entry for entry in self.loads if entry[1] == name]


def lane_pairs(symbols, lanes):
    x = (symbols[0][:lanes], symbols[1][:lanes])
    y = (symbols[2][:lanes], symbols[3][:lanes])
    return x, y


IDENTITY = (np.array([fxp.TAP_ONE, 0, 0, fxp.TAP_ONE], dtype=np.int64), np.zeros(4, dtype=np.int64))


def unit_form():
    return np.array([fxp.TAP_ONE << 8, 0], dtype=np.int64), np.zeros(2, dtype=np.int64)


def matrix_loop(first, steps, read, write, shift, step_of):
    """Loads expected from a matrix loop with beats in clocks first, first + 1, ...

    step_of(index, views) gives the step of beat index from the views read in
    clock first + index + read; the write at the end of clock first + index +
    write adds it with the renormalization of the views five clocks earlier.
    """
    acc_re, acc_im = unit_form()
    views = {}
    pending = {}
    expected = []
    for clock in range(first, first + steps + write + 1):
        views[clock] = adapt.views(acc_re, acc_im)
        index = clock - first - read
        if 0 <= index < steps:
            pending[index] = step_of(index, views[clock])
        index = clock - first - write
        if 0 <= index < steps:
            before = views.get(clock - 5, adapt.views(*unit_form()))
            acc_re, acc_im = adapt.matrix_write(acc_re, acc_im, *pending.pop(index), shift,
                                                adapt.renormalization(*before))
            expected.append(adapt.form_elements(acc_re, acc_im))
    return expected


def blind_fir_expectation(unit, beats, block_log2, leak=0, fmt=0, mode=adapt.MODE_CMA, mu=MU_CMA):
    """Accumulators after each block of blind beats, with the tracker at the identity."""
    acc_re, acc_im = unit.reset_accumulators()
    active = adapt.active_taps(unit.ntaps, unit.ntaps)
    results = []
    sum_re = np.zeros_like(acc_re)
    sum_im = np.zeros_like(acc_re)
    power = 0
    for index, (symbols, regs4) in enumerate(beats):
        x, y = lane_pairs(symbols, unit.lanes)
        ex = adapt.blind_error(*x, mode, fmt)[:2]
        ey = adapt.blind_error(*y, mode, fmt)[:2]
        ex, ey = adapt.error_at_fir(ex, ey, *IDENTITY)
        g_re, g_im = adapt.fir_gradient(ex, ey, (regs4[0], regs4[1]), (regs4[2], regs4[3]))
        sum_re += g_re
        sum_im += g_im
        power += adapt.error_power(ex, ey)
        if (index + 1) % (1 << block_log2) == 0:
            acc_re, acc_im = adapt.fir_write(acc_re, acc_im, sum_re, sum_im, mu, unit.step_log2, block_log2,
                                             leak, active)
            results.append((index, acc_re.copy(), acc_im.copy(), adapt.block_power(power, unit.lanes_log2, block_log2)))
            sum_re[:] = 0
            sum_im[:] = 0
            power = 0
    return results


def compare_taps(load, acc_re, acc_im, what):
    re = load[2].reshape(4, -1)
    im = load[3].reshape(4, -1)
    want_re, want_im = adapt.acc_value(acc_re), adapt.acc_value(acc_im)
    bad = np.argwhere((re != want_re) | (im != want_im))
    if bad.size:
        f, n = bad[0]
        raise AssertionError(f"{what}: filter {f} tap {n} is {re[f, n]}{im[f, n]:+d}j, "
                             f"model {want_re[f, n]}{want_im[f, n]:+d}j ({len(bad)} taps differ)")


async def blind_fir(dut, block_log2):
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN | (block_log2 << BLOCK_LSB))
    count = 3 << block_log2
    beats = [(unit.symbols(), unit.regressors()) for _ in range(count)]
    first = 40
    for index, (symbols, regs4) in enumerate(beats):
        unit.beat(first + index, symbols, regs4)
    expected = blind_fir_expectation(unit, beats, block_log2)
    await unit.wait_until(first + count + 40)
    loads = unit.loads_of("taps")
    unit.log(f"block of {1 << block_log2} beats: {len(loads)} tap loads at clocks {[c for c, *_ in loads]}")
    assert len(loads) == len(expected), f"{len(loads)} tap loads, model {len(expected)}"
    for load, (index, acc_re, acc_im, power) in zip(loads, expected):
        assert load[0] == first + index + BLIND_LOAD, f"tap load in clock {load[0]}, expected {first + index + BLIND_LOAD}"
        assert load[4] == 0, "a loop write is loaded without a mark"
        compare_taps(load, acc_re, acc_im, f"block ending with beat {index}")
    err = int(dut.ad_err.value)
    unit.log(f"ADAPT_ERR 0x{err:08x}, model POWER {expected[-1][3]}")
    assert err & 0xFFFF == expected[-1][3], "block error power"
    assert (err >> 24) & 3 == adapt.MODE_CMA, "FIR error mode"
    assert not unit.loads_of("trk") and not unit.loads_of("rot"), "a disabled loop wrote its matrix"


@cocotb.test()
async def fir_cma_one_beat_blocks(dut):
    """CMA block update, one beat per block: taps, block power, mode and the load in clock t + 14."""
    await blind_fir(dut, 0)


@cocotb.test()
async def fir_cma_four_beat_blocks(dut):
    """CMA block update summed over four beats."""
    await blind_fir(dut, 2)


def single_lane_beat(unit, x=(500, 0), y=(0, 0), reg_lane=0, reg_tap=None, reg=(1000, 0), reg_pol=0, lane=0):
    """One beat with one nonzero symbol per polarization on one lane and one nonzero regressor."""
    symbols = [np.zeros(unit.p, dtype=np.int64) for _ in range(4)]
    symbols[0][lane], symbols[1][lane] = x
    symbols[2][lane], symbols[3][lane] = y
    regs4 = [np.zeros((unit.lanes, unit.ntaps), dtype=np.int64) for _ in range(4)]
    tap = unit.centre if reg_tap is None else reg_tap
    regs4[2 * reg_pol][reg_lane, tap], regs4[2 * reg_pol + 1][reg_lane, tap] = reg
    return symbols, regs4


async def fir_single_lane(dut, lane, reg_pol=0):
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN)
    lane = min(lane, unit.lanes - 1)
    beats = [single_lane_beat(unit, reg_tap=unit.centre - 2, lane=lane, reg_lane=lane, reg_pol=reg_pol)]
    unit.beat(40, *beats[0])
    expected = blind_fir_expectation(unit, beats, 0)
    await unit.wait_until(80)
    loads = unit.loads_of("taps")
    index, acc_re, acc_im, _ = expected[0]
    changed = np.argwhere(adapt.acc_value(acc_re) != adapt.acc_value(unit.reset_accumulators()[0]))
    unit.log(f"single lane: model changes taps {changed.tolist()} to "
             f"{[int(adapt.acc_value(acc_re)[f, n]) for f, n in changed]}; "
             f"{len(loads)} loads at {[c for c, *_ in loads]}")
    assert len(loads) == 1, f"{len(loads)} tap loads, expected 1"
    compare_taps(loads[0], acc_re, acc_im, f"single lane CMA step on lane {lane}")


@cocotb.test()
async def fir_cma_single_lane(dut):
    """One symbol on lane 0 of X and one X regressor: only hxx at that tap moves, by the rounded LMS step."""
    await fir_single_lane(dut, 0)


@cocotb.test()
async def fir_cma_y_regressor(dut):
    """One symbol on lane 0 of X and one Y regressor: only hxy moves."""
    await fir_single_lane(dut, 0, reg_pol=1)


@cocotb.test()
async def tracker_single_lane(dut):
    """x = 2000 and y = 300j on lane 0 only: b steps by q = (|y|^2 - |x|^2) x conj(y) / 2 of that lane."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=TRK_EN)
    symbols, regs4 = single_lane_beat(unit, x=(2000, 0), y=(0, 300))
    unit.beat(40, symbols, regs4)
    await unit.wait_until(80)
    x, y = lane_pairs(symbols, unit.lanes)
    q = adapt.tracker_q(x, y, unit.lanes_log2)
    assert q[1] != 0, "stimulus gives no tracker step"
    (re, im), = matrix_loop(40, 1, 6, 8, MU_TRK + 6 + unit.slow, lambda index, views: adapt.tracker_step(q, *views))
    loads = unit.loads_of("trk")
    unit.log(f"tracker single lane: loads {[(c, list(r), list(i)) for c, _, r, i, _ in loads]}, "
             f"model {list(re)} {list(im)}")
    assert len(loads) == 1, f"{len(loads)} tracker loads, expected 1"
    assert re[1] or im[1], "the step does not reach the 16-bit view of b"
    assert np.array_equal(loads[0][2], re) and np.array_equal(loads[0][3], im)


@cocotb.test()
async def fir_leakage(dut):
    """Zero error with LEAK = 4: every write drains acc / 16."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN | (4 << LEAK_LSB))
    zero = [np.zeros(unit.p, dtype=np.int64)] * 4
    beats = [(zero, unit.regressors()) for _ in range(3)]
    for index, (symbols, regs4) in enumerate(beats):
        unit.beat(40 + 20 * index, symbols, regs4)
    await unit.wait_until(120)
    acc_re, acc_im = unit.reset_accumulators()
    loads = unit.loads_of("taps")
    assert len(loads) == 3, f"{len(loads)} tap loads, expected 3"
    for load in loads:
        acc_re = acc_re - (acc_re >> 4)
        compare_taps(load, acc_re, acc_im, "leakage")
    unit.log(f"centre tap after three leaks: {loads[-1][2][unit.centre]}")


@cocotb.test()
async def tracker_update(dut):
    """Tracker steps from back-to-back beats: a16 and b16 read at t + 6, written at t + 8, loaded in t + 9."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=TRK_EN)
    count = 12
    first = 40
    beats = [(unit.symbols(), unit.regressors()) for _ in range(count)]
    for index, (symbols, regs4) in enumerate(beats):
        unit.beat(first + index, symbols, regs4)
    await unit.wait_until(first + count + 30)

    # a write at the end of t' + 8 is seen by the read in t + 6 when t' + 8 < t + 6
    def tracker_step(index, views):
        x, y = lane_pairs(beats[index][0], unit.lanes)
        return adapt.tracker_step(adapt.tracker_q(x, y, unit.lanes_log2), *views)

    expected = matrix_loop(first, count, 6, 8, MU_TRK + 6 + unit.slow, tracker_step)
    loads = unit.loads_of("trk")
    assert len(loads) == count, f"{len(loads)} tracker loads, expected {count}"
    for index, (load, (re, im)) in enumerate(zip(loads, expected)):
        assert load[0] == first + index + TRACKER_LOAD, f"tracker load in clock {load[0]}"
        assert np.array_equal(load[2], re) and np.array_equal(load[3], im), \
            f"beat {index}: tracker {load[2]} {load[3]}, model {re} {im}"
    unit.log(f"tracker after {count} beats: {loads[-1][2]} {loads[-1][3]}")


@cocotb.test()
async def rotation_update(dut):
    """Rotation steps with the tracker and taps at reset: c16 and d16 read at t + 12, loaded in t + 16."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=ROT_EN)
    count = 12
    first = 40
    beats = [(unit.symbols(), unit.regressors()) for _ in range(count)]
    for index, (symbols, regs4) in enumerate(beats):
        unit.beat(first + index, symbols, regs4)
    await unit.wait_until(first + count + 30)
    taps_re, taps_im = unit.reset_accumulators()
    g_re, g_im = adapt.detector_response(adapt.acc_value(taps_re), adapt.acc_value(taps_im), unit.ntaps)
    q_re, q_im = adapt.rotation_q(*IDENTITY, g_re, g_im)

    def rotation_step(index, views):
        symbols, regs4 = beats[index]
        x, y = lane_pairs(symbols, unit.lanes)
        ex = adapt.blind_error(*x, adapt.MODE_CMA, 0)[:2]
        ey = adapt.blind_error(*y, adapt.MODE_CMA, 0)[:2]
        ux = (regs4[0][:, unit.centre], regs4[1][:, unit.centre])
        uy = (regs4[2][:, unit.centre], regs4[3][:, unit.centre])
        return adapt.rotation_step(ex, ey, ux, uy, q_re, q_im, *views, unit.lanes_log2)

    expected = matrix_loop(first, count, 12, 15, MU_TRK + 7 + unit.slow, rotation_step)
    loads = unit.loads_of("rot")
    assert len(loads) == count, f"{len(loads)} rotation loads, expected {count}"
    for index, (load, (re, im)) in enumerate(zip(loads, expected)):
        assert load[0] == first + index + ROTATION_LOAD, f"rotation load in clock {load[0]}"
        assert np.array_equal(load[2], re) and np.array_equal(load[3], im), \
            f"beat {index}: rotation {load[2]} {load[3]}, model {re} {im}"
    unit.log(f"rotation after {count} beats: {loads[-1][2]} {loads[-1][3]}")


@cocotb.test()
async def loops_take_cma_in_rde_mode(dut):
    """16QAM in the RDE state: one beat steps the rotation by the CMA error, not the RDE error."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=TRK_EN | ROT_EN, state=adapt.SEQ_RDE)
    dut.cm_pend_format.value = unit.static["cm_pend_format"] = adapt.QAM16
    symbols, regs4 = unit.symbols(1000), unit.regressors()

    # the token on the beat commits 16QAM for its blind error
    unit.beat(40, symbols, regs4, tag=1)
    await unit.wait_until(80)
    x, y = lane_pairs(symbols, unit.lanes)
    ux = (regs4[0][:, unit.centre], regs4[1][:, unit.centre])
    uy = (regs4[2][:, unit.centre], regs4[3][:, unit.centre])
    taps_re, taps_im = unit.reset_accumulators()
    g_re, g_im = adapt.detector_response(adapt.acc_value(taps_re), adapt.acc_value(taps_im), unit.ntaps)
    q_re, q_im = adapt.rotation_q(*IDENTITY, g_re, g_im)

    def expected(mode):
        ex, ey = adapt.blind_error(*x, mode, adapt.QAM16), adapt.blind_error(*y, mode, adapt.QAM16)
        trk = matrix_loop(40, 1, 6, 8, MU_TRK + 6 + unit.slow,
                          lambda index, views: adapt.tracker_step(adapt.tracker_q(x, y, unit.lanes_log2), *views))
        rot = matrix_loop(40, 1, 12, 15, MU_TRK + 7 + unit.slow,
                          lambda index, views: adapt.rotation_step(ex[:2], ey[:2], ux, uy, q_re, q_im, *views,
                                                                   unit.lanes_log2))
        return [trk[0], rot[0]]

    cma, rde = expected(adapt.LOOP_MODE), expected(adapt.MODE_RDE)
    assert any(not np.array_equal(c[0], r[0]) for c, r in zip(cma, rde)), "stimulus does not tell CMA from RDE"
    for name, (re, im) in zip(("trk", "rot"), cma):
        loads = unit.loads_of(name)
        unit.log(f"{name}: loads {[(c, list(r), list(i)) for c, _, r, i, _ in loads]}, CMA model {list(re)} {list(im)}")
        assert len(loads) == 1, f"{len(loads)} {name} loads, expected 1"
        assert np.array_equal(loads[0][2], re) and np.array_equal(loads[0][3], im), f"{name} step is not the CMA step"


def ref_tag(unit, kind, signs_x, signs_y):
    """Reference-beat tag (kind is TAG_TRN or TAG_PLT) whose lanes carry the given reference sign pairs."""
    tag = 1 << kind
    for lane in range(unit.p):
        tag |= int(signs_x[0][lane]) << (TAG_REFX + 2 * lane)
        tag |= int(signs_x[1][lane]) << (TAG_REFX + 2 * lane + 1)
        tag |= int(signs_y[0][lane]) << (TAG_REFX + 2 * unit.p + 2 * lane)
        tag |= int(signs_y[1][lane]) << (TAG_REFX + 2 * unit.p + 2 * lane + 1)
    return tag


@cocotb.test()
async def fir_decision_update(dut):
    """Decision-directed update: decisions on data and training lanes, the pilot reference on lane 0.

    The training references are the opposite corner of every decision, so
    a target taken from them differs from the decision on every dimension.
    """
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN, state=SEQ_DD)
    acc_re, acc_im = unit.reset_accumulators()
    active = adapt.active_taps(unit.ntaps, unit.ntaps)
    first = 40
    expected = []
    for index, kind in enumerate(("data", "training", "pilot", "training")):
        mimo_clock = first + 40 * index
        regs4 = unit.regressors()
        unit.beat(mimo_clock, unit.symbols(), regs4)
        nco = unit.rng.integers(0, 1024, unit.lanes)
        unit.at(mimo_clock + 8, fo_valid=1, fo_phase=pack(nco, 10))
        z = unit.symbols(1100)
        phase_x, phase_y = unit.rng.integers(0, 1024, unit.p), unit.rng.integers(0, 1024, unit.p)

        # pick the reference signs and the tag of the beat
        if kind == "training":
            signs_x = np.array([z[0] >= 0, z[1] >= 0], dtype=np.int64)
            signs_y = np.array([z[2] >= 0, z[3] >= 0], dtype=np.int64)
            tag = ref_tag(unit, TAG_TRN, signs_x, signs_y)
        else:
            signs_x = unit.rng.integers(0, 2, (2, unit.p))
            signs_y = unit.rng.integers(0, 2, (2, unit.p))
            tag = ref_tag(unit, TAG_PLT, signs_x, signs_y) if kind == "pilot" else 0
        pre_clock = mimo_clock + 30
        unit.at(pre_clock, cp_pre_valid=1, cp_pre_xi=pack(z[0], 12), cp_pre_xq=pack(z[1], 12),
                cp_pre_yi=pack(z[2], 12), cp_pre_yq=pack(z[3], 12), cp_pre_phase_x=pack(phase_x, 10),
                cp_pre_phase_y=pack(phase_y, 10), cp_pre_tag=tag)

        # model the step with the reference on lane 0 of the pilot only
        lanes = unit.lanes
        known = np.zeros(lanes, dtype=bool)
        known[0] = kind == "pilot"
        ex = adapt.dd_error(z[0][:lanes], z[1][:lanes], 0, known, signs_x[0][:lanes], signs_x[1][:lanes],
                            nco + phase_x[:lanes])[:2]
        ey = adapt.dd_error(z[2][:lanes], z[3][:lanes], 0, known, signs_y[0][:lanes], signs_y[1][:lanes],
                            nco + phase_y[:lanes])[:2]
        ex, ey = adapt.error_at_fir(ex, ey, *IDENTITY)
        g_re, g_im = adapt.fir_gradient(ex, ey, (regs4[0], regs4[1]), (regs4[2], regs4[3]))
        acc_re, acc_im = adapt.fir_write(acc_re, acc_im, g_re, g_im, MU_DD, unit.step_log2, 0, 0, active)
        expected.append((pre_clock + DECISION_LOAD, kind, acc_re.copy(), acc_im.copy()))
    await unit.wait_until(first + 40 * 4 + 40)
    loads = unit.loads_of("taps")
    unit.log(f"decision tap loads at clocks {[c for c, *_ in loads]}, model {[c for c, *_ in expected]}")
    assert len(loads) == len(expected), f"{len(loads)} tap loads, model {len(expected)}"
    for number, (load, (clock, kind, want_re, want_im)) in enumerate(zip(loads, expected)):
        assert load[0] == clock, f"decision load {number} ({kind} beat) in clock {load[0]}, expected {clock}"
        compare_taps(load, want_re, want_im, f"decision beat {number} ({kind})")
    assert (int(dut.ad_err.value) >> 24) & 3 == adapt.MODE_DD, "FIR error mode is not decision"


async def write_window(unit, index, value):
    dut = unit.dut
    await FallingEdge(dut.clk)
    dut.ad_win_req.value = 1
    dut.ad_win_we.value = 1
    dut.ad_win_addr.value = index
    dut.ad_win_wdata.value = value & 0xFFFFFFFF
    for _ in range(100):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if int(dut.ad_win_ack.value):
            assert not int(dut.ad_win_err.value), f"window write to {index} refused"
            # hold the request through the acknowledge, drop it after
            await FallingEdge(dut.clk)
            dut.ad_win_req.value = 0
            dut.ad_win_we.value = 0
            return
    raise AssertionError(f"window write to {index} not acknowledged")


@cocotb.test()
async def centering_shift(dut):
    """Energy two taps off centre during CMA: one unmarked shift of all four filters, counted in CSHIFT."""
    unit = Unit(dut)
    dut.rst_n.value = 0
    unit.static = {"cfg_ctrl": 0, "cfg_adapt_ctrl": CENTER_EN, "cfg_adapt_thr": RST_THR, "seq_state": SEQ_CMA,
                   "cm_pend_taps": unit.ntaps, "cm_pend_mu": RST_MU, "cm_pend_format": 0}
    unit.idle()
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # move hxx and hyy two taps towards NTAPS - 1 while the host owns the taps
    off = unit.centre + 2
    for f, n, value in ((0, unit.centre, 0), (3, unit.centre, 0), (0, off, fxp.TAP_ONE), (3, off, fxp.TAP_ONE)):
        await write_window(unit, f * 32 + n, value)
    acc_re = np.zeros((4, unit.ntaps), dtype=np.int64)
    acc_re[0, off] = acc_re[3, off] = fxp.TAP_ONE << 8
    moment, energy = adapt.centroid(adapt.acc_value(acc_re), np.zeros_like(acc_re))
    assert adapt.centering_request(moment, energy) == 1

    # give the taps to the adaptation with every loop off
    unit.static["cfg_ctrl"] = ADAPT_EN
    unit.idle()
    cocotb.start_soon(unit.run())
    await unit.wait_until(80)
    loads = unit.loads_of("taps")
    unit.log(f"centering loads at clocks {[c for c, *_ in loads]}")
    assert len(loads) == 1, f"{len(loads)} tap loads, expected one centering shift"
    shifted_re, shifted_im = adapt.shift_rows(acc_re, np.zeros_like(acc_re), range(4), 1)
    compare_taps(loads[0], shifted_re, shifted_im, "centering shift")
    assert loads[0][4] == 0, "a centering shift is pushed without a mark"
    err = int(dut.ad_err.value)
    cshift = (err >> 28) - 16 if err >> 31 else err >> 28
    centroid = int(dut.ad_centroid.value)
    unit.log(f"ADAPT_ERR 0x{err:08x}, ADAPT_CENTROID 0x{centroid:08x}")
    assert cshift == 1, f"CSHIFT {cshift}, expected 1"
    assert centroid == adapt.centroid_register(*adapt.centroid(adapt.acc_value(shifted_re), np.zeros_like(acc_re)))


@cocotb.test()
async def reseed_after_adaptation(dut):
    """Re-seed of the adapted accumulators: Y row from the X row, marked push, Y taps as the model's."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN)
    beats = [(unit.symbols(), unit.regressors()) for _ in range(2)]
    for index, (symbols, regs4) in enumerate(beats):
        unit.beat(40 + index, symbols, regs4)
    expected = blind_fir_expectation(unit, beats, 0)
    unit.at(80, seq_reseed=1)
    await unit.wait_until(110)
    acc_re, acc_im = expected[-1][1], expected[-1][2]
    new_re, new_im = adapt.reseed_acc(acc_re, acc_im)
    loads = unit.loads_of("taps")
    assert len(loads) == 3, f"{len(loads)} tap loads, expected two updates and the re-seed"
    assert loads[-1][4] == 1, "the re-seed push is marked"
    compare_taps(loads[-1], new_re, new_im, "re-seed")
    unit.log("re-seed of the adapted set matches the model")
