"""zm_adapt window, pushes, row operations and detector against a reference."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from zmdv.sim import params_from_env

ONE = 16384
ADAPT_EN = 2


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def neg(v):
    return 32767 if v == -32768 else -v


def clip16(v):
    return max(-32768, min(32767, v))


class AdaptModel:
    def __init__(self, ntaps):
        self.n = ntaps
        self.c = (ntaps - 1) // 2
        self.reset()

    def reset(self):
        n, c = self.n, self.c
        self.taps = [[(0, 0)] * n for _ in range(4)]
        self.taps[0][c] = (ONE, 0)
        self.taps[3][c] = (ONE, 0)
        # each matrix is held as the 16-bit views of (a, b) of [a b; -conj b conj a]
        self.trk_form = [(ONE, 0), (0, 0)]
        self.rot_form = [(ONE, 0), (0, 0)]
        self.yshift = 0

    def reseed(self):
        n = self.n
        xx, xy = self.taps[0], self.taps[1]
        self.taps[3] = [(xx[n - 1 - k][0], neg(xx[n - 1 - k][1])) for k in range(n)]
        self.taps[2] = [(neg(xy[n - 1 - k][0]), xy[n - 1 - k][1]) for k in range(n)]

    def swap(self):
        self.taps = [self.taps[2], self.taps[3], self.taps[0], self.taps[1]]
        a, b = self.trk_form
        self.trk_form = [(a[0], neg(a[1])), (neg(b[0]), b[1])]

    @staticmethod
    def write_form(form, element, value):
        """A matrix word write sets the value that its element is built from."""
        re, im = value
        if element == 0:
            form[0] = (re, im)
        elif element == 1:
            form[1] = (re, im)
        elif element == 2:
            form[1] = (neg(re), im)
        else:
            form[0] = (re, neg(im))

    @staticmethod
    def elements(form):
        a, b = form
        return [a, b, (neg(b[0]), b[1]), (a[0], neg(a[1]))]

    @property
    def trk(self):
        return self.elements(self.trk_form)

    @property
    def rot(self):
        return self.elements(self.rot_form)

    def yshift_op(self, step):
        n = self.n
        for f in (2, 3):
            row = self.taps[f]
            self.taps[f] = [row[k + 2 * step] if 0 <= k + 2 * step < n else (0, 0) for k in range(n)]
        self.yshift = max(-8, min(7, self.yshift + step))

    def det_mag(self, count):
        mask = [abs(k - self.c) <= count // 2 for k in range(self.n)]
        g = []
        for f in range(4):
            re = sum(t[0] for t, m in zip(self.taps[f], mask) if m)
            im = sum(t[1] for t, m in zip(self.taps[f], mask) if m)
            g.append((clip16(re >> 2), clip16(im >> 2)))
        a = (g[0][0] * g[3][0] - g[0][1] * g[3][1], g[0][0] * g[3][1] + g[0][1] * g[3][0])
        b = (g[1][0] * g[2][0] - g[1][1] * g[2][1], g[1][0] * g[2][1] + g[1][1] * g[2][0])
        d = (clip16((a[0] - b[0]) >> 16), clip16((a[1] - b[1]) >> 16))
        return max(abs(d[0]), abs(d[1]))

    def bus(self):
        flat = [e for row in self.taps for e in row]
        return flat


class Bench:
    def __init__(self, dut):
        self.dut = dut
        params = params_from_env()
        self.p, self.n = params["P"], params["NTAPS"]
        self.model = AdaptModel(self.n)
        self.loads = []

    def taps_on_bus(self):
        re = int(self.dut.ad_taps_re.value)
        im = int(self.dut.ad_taps_im.value)
        return [(s16(re >> (16 * i)), s16(im >> (16 * i))) for i in range(4 * self.n)]

    def mat_on_bus(self, name):
        re = int(getattr(self.dut, f"ad_{name}_re").value)
        im = int(getattr(self.dut, f"ad_{name}_im").value)
        return [(s16(re >> (16 * i)), s16(im >> (16 * i))) for i in range(4)]

    def now(self):
        return int(get_sim_time(unit="ns")) // 2

    async def monitor(self):
        """Record every load strobe with the clock number and bus contents."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            clock = self.now()
            for name in ("rot", "taps", "trk"):
                if int(getattr(dut, f"ad_{name}_load").value):
                    value = self.taps_on_bus() if name == "taps" else self.mat_on_bus(name)
                    mark = int(dut.ad_taps_mark.value) if name == "taps" else 0
                    done = int(dut.ad_reseed_done.value) if name == "taps" else 0
                    self.loads.append((clock, name, value, mark, done))
            if int(dut.ad_reseed_done.value):
                assert int(dut.ad_taps_load.value) and int(dut.ad_taps_mark.value)

    async def access(self, we, addr, data=0):
        """One window access, request held until the acknowledge. Returns (rdata, err, seen clock)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.ad_win_req.value = 1
        dut.ad_win_we.value = we
        dut.ad_win_addr.value = addr
        dut.ad_win_wdata.value = data & 0xFFFFFFFF
        start = self.now()
        while True:
            await FallingEdge(dut.clk)
            if int(dut.ad_win_ack.value):
                break
            assert self.now() - start < 60, "window access never acknowledged"
        ack_clock = self.now()
        rdata, err = int(dut.ad_win_rdata.value), int(dut.ad_win_err.value)
        await FallingEdge(dut.clk)
        dut.ad_win_req.value = 0
        return rdata, err, ack_clock - 1

    async def pulse(self, name, **extra):
        """Hold a request for one clock, return that clock."""
        dut = self.dut
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        for key, value in extra.items():
            getattr(dut, key).value = value
        clock = self.now()
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        return clock

    async def idle(self, clocks):
        for _ in range(clocks):
            await RisingEdge(self.dut.clk)


def word(c):
    return (c[0] & 0xFFFF) | ((c[1] & 0xFFFF) << 16)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = Bench(dut)
    for name in ("rst_n", "mi_valid", "mi_tag", "cp_pre_valid", "fo_valid", "seq_clear", "seq_reseed", "sy_swap_req",
                 "sy_yshift_req", "sy_yshift", "ad_win_req", "ad_win_we", "ad_win_addr", "ad_win_wdata",
                 "seq_state", "cm_pend_mu", "cm_pend_format", "mi_reg_valid"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = bench.n
    dut.cfg_ctrl.value = 0
    dut.cfg_adapt_ctrl.value = 0x20
    dut.cfg_adapt_thr.value = 0x019A0400
    cocotb.start_soon(bench.monitor())
    await bench.idle(3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


@cocotb.test()
async def window_and_push(dut):
    bench = await start(dut)
    rng = random.Random(3)
    n, model = bench.n, bench.model
    # first clock after reset: a read is served
    rdata, err, _ = await bench.access(0, n // 2 * 0 + (n - 1) // 2)
    assert (rdata, err) == (ONE, 0), f"reset tap read {rdata:#x} {err}"
    # reset contents
    for f in range(4):
        for k in range(n):
            rdata, err, _ = await bench.access(0, f * 32 + k)
            assert err == 0 and rdata == word(model.taps[f][k]), f"reset tap {f},{k}"
    # refused indices
    for addr in (n, 31, 128, 255, 265, 511, 4095):
        rdata, err, _ = await bench.access(0, addr)
        assert err == 1 and rdata == 0, f"index {addr} not refused"
    # writes refused while adaptation owns the taps
    dut.cfg_ctrl.value = ADAPT_EN
    rdata, err, _ = await bench.access(1, 5, 0x12345678)
    assert err == 1
    rdata, err, _ = await bench.access(1, 264, 7)
    assert err == 1
    assert not bench.loads, "refused push loaded"
    dut.cfg_ctrl.value = 0
    # load a full random set, then push it
    for f in range(4):
        for k in range(n):
            value = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
            model.taps[f][k] = value
            _, err, _ = await bench.access(1, f * 32 + k, word(value))
            assert err == 0
    for m in range(4):
        trk_value = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
        rot_value = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
        model.write_form(model.trk_form, m, trk_value)
        model.write_form(model.rot_form, m, rot_value)
        await bench.access(1, 256 + m, word(trk_value))
        await bench.access(1, 260 + m, word(rot_value))
    for m in range(4):
        rdata, _, _ = await bench.access(0, 256 + m)
        assert rdata == word(model.trk[m]), f"tracker element {m} reads {rdata:#010x}"
        rdata, _, _ = await bench.access(0, 260 + m)
        assert rdata == word(model.rot[m]), f"rotation element {m} reads {rdata:#010x}"
    assert not bench.loads, "a load without a push"
    for f in range(4):
        for k in range(n):
            rdata, err, _ = await bench.access(0, f * 32 + k)
            assert rdata == word(model.taps[f][k])
    _, err, seen = await bench.access(1, 264, 7)
    assert err == 0
    await bench.idle(20)
    got = [(c - seen, name, v, mark) for c, name, v, mark, _ in bench.loads]
    assert [(d, name) for d, name, _, _ in got] == [(1, "rot"), (7, "taps"), (14, "trk")], got
    assert got[0][2] == model.rot and got[1][2] == model.bus() and got[2][2] == model.trk
    assert got[1][3] == 0, "host push marked"
    # a window access waits for the push in flight
    bench.loads.clear()
    _, _, seen = await bench.access(1, 264, 1)
    _, _, seen2 = await bench.access(0, 0)
    assert seen2 - seen >= 8, f"read served while a push was in flight ({seen2 - seen})"
    dut._log.info("window and push checks passed")


@cocotb.test()
async def row_operations(dut):
    bench = await start(dut)
    rng = random.Random(11)
    n, model = bench.n, bench.model
    for f in range(4):
        for k in range(n):
            model.taps[f][k] = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
            await bench.access(1, f * 32 + k, word(model.taps[f][k]))
    model.taps[0][0] = (0, -32768)
    model.taps[1][n - 1] = (-32768, 5)
    await bench.access(1, 0, word(model.taps[0][0]))
    await bench.access(1, 32 + n - 1, word(model.taps[1][n - 1]))
    for m in range(4):
        value = (rng.randint(-32768, 32767), rng.randint(-32768, 32767))
        model.write_form(model.trk_form, m, value)
        await bench.access(1, 256 + m, word(value))
    ops = ["swap", "reseed", "yshift1", "yshift-1", "swap", "yshift-4", "yshift3", "yshift-2", "yshift-4",
           "yshift-4", "yshift2", "reseed"]
    for op in ops:
        bench.loads.clear()
        if op == "swap":
            t = await bench.pulse("sy_swap_req")
            model.swap()
        elif op == "reseed":
            t = await bench.pulse("seq_reseed")
            model.reseed()
        else:
            step = int(op[6:])
            t = await bench.pulse("sy_yshift_req", sy_yshift=step & 7)
            dut.sy_yshift.value = 0
            model.yshift_op(step)
        await bench.idle(25)
        taps = [x for x in bench.loads if x[1] == "taps"]
        trks = [x for x in bench.loads if x[1] == "trk"]
        assert len(taps) == 1 and taps[0][3] == 1, f"{op}: {len(taps)} tap loads"
        assert taps[0][0] - t == 8, f"{op}: tap load {taps[0][0] - t} clocks after the request"
        assert taps[0][2] == model.bus(), f"{op}: pushed taps differ"
        assert taps[0][4] == int(op == "reseed"), f"{op}: reseed done"
        if op in ("swap", "reseed"):
            assert len(trks) == 1 and trks[0][0] - taps[0][0] == 7 and trks[0][2] == model.trk, op
        else:
            assert not trks, op
        for f in range(4):
            for k in range(n):
                rdata, _, _ = await bench.access(0, f * 32 + k)
                assert rdata == word(model.taps[f][k]), f"{op}: readback {f},{k}"
        status = int(dut.ad_status.value)
        yshift = (status >> 4) & 0xF
        assert (yshift - 16 if yshift & 8 else yshift) == model.yshift, f"{op}: status {status:#x}"
    # requests together run in priority order, one push each
    bench.loads.clear()
    await FallingEdge(dut.clk)
    dut.sy_swap_req.value = 1
    dut.seq_reseed.value = 1
    dut.sy_yshift_req.value = 1
    dut.sy_yshift.value = 1
    await FallingEdge(dut.clk)
    dut.sy_swap_req.value = 0
    dut.seq_reseed.value = 0
    dut.sy_yshift_req.value = 0
    await bench.idle(80)
    model.reseed()
    first = model.bus()
    model.swap()
    second = model.bus()
    model.yshift_op(1)
    third = model.bus()
    taps = [x for x in bench.loads if x[1] == "taps"]
    assert [x[2] for x in taps] == [first, second, third], "priority order"
    assert [x[4] for x in taps] == [1, 0, 0]
    assert taps[1][0] - taps[0][0] >= 15 and taps[2][0] - taps[1][0] >= 15
    # restart while adaptation owns the taps
    dut.cfg_ctrl.value = ADAPT_EN
    bench.loads.clear()
    t = await bench.pulse("seq_clear")
    await bench.idle(20)
    model.reset()
    names = [(c - t, name) for c, name, _, _, _ in bench.loads]
    assert names == [(2, "rot"), (8, "taps"), (15, "trk")], names
    assert bench.loads[1][2] == model.bus() and bench.loads[1][3] == 0
    dut._log.info(f"{len(ops) + 4} row operations checked")


@cocotb.test()
async def singularity(dut):
    bench = await start(dut)
    n, model = bench.n, bench.model
    singular_clocks = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.ad_singular.value):
                singular_clocks.append(bench.now())

    cocotb.start_soon(watch())
    await bench.idle(15)
    status = int(dut.ad_status.value)
    assert status >> 16 == model.det_mag(n) == 256, f"unit taps det {status >> 16}"
    assert int(dut.ad_converged.value) == 1
    # Y row equal to the X row: singular, but only reported under adaptation
    for k in range(n):
        model.taps[2][k] = model.taps[0][k]
        model.taps[3][k] = model.taps[1][k]
        await bench.access(1, 64 + k, word(model.taps[2][k]))
        await bench.access(1, 96 + k, word(model.taps[3][k]))
    await bench.idle(15)
    assert int(dut.ad_status.value) >> 16 == 0 and not singular_clocks
    dut.cfg_ctrl.value = ADAPT_EN
    await bench.idle(5)
    assert len(singular_clocks) == 1, singular_clocks
    assert int(dut.ad_converged.value) == 0
    await bench.idle(20)
    assert len(singular_clocks) == 1, "pulse repeated"
    # re-seed makes the response regular again
    await bench.pulse("seq_reseed")
    model.reseed()
    await bench.idle(30)
    status = int(dut.ad_status.value)
    assert status >> 16 == model.det_mag(n) and not (status >> 1) & 1, f"after reseed {status:#x}"
    # the active tap count switches on the mimo token and changes the sums
    dut.cfg_ctrl.value = 0
    rng = random.Random(2)
    for k in range(n):
        for f in range(4):
            model.taps[f][k] = (rng.randint(-6000, 6000), rng.randint(-6000, 6000))
            await bench.access(1, f * 32 + k, word(model.taps[f][k]))
    for count in (n, 5, 1, 3, n):
        await FallingEdge(dut.clk)
        dut.cm_pend_taps.value = count
        dut.mi_valid.value = 1
        dut.mi_tag.value = 1
        await FallingEdge(dut.clk)
        dut.mi_valid.value = 0
        dut.mi_tag.value = 0
        await bench.idle(15)
        got = int(dut.ad_status.value) >> 16
        assert got == model.det_mag(count), f"count {count}: det {got}, expected {model.det_mag(count)}"
    dut._log.info("detector checked")


@cocotb.test()
async def reset_in_operation(dut):
    bench = await start(dut)
    model = bench.model
    await bench.access(1, 0, 0x00010002)
    await bench.pulse("sy_swap_req")
    await bench.idle(4)
    await FallingEdge(dut.clk)
    dut.ad_win_req.value = 1
    dut.ad_win_we.value = 1
    dut.ad_win_addr.value = 1
    dut.ad_win_wdata.value = 0x7777
    dut.rst_n.value = 0
    await bench.idle(3)
    assert int(dut.ad_win_ack.value) == 0 and int(dut.ad_taps_load.value) == 0
    await FallingEdge(dut.clk)
    bench.loads.clear()
    dut.rst_n.value = 1
    # the held request is seen in the first clock after reset
    await FallingEdge(dut.clk)
    assert int(dut.ad_win_ack.value) == 1 and int(dut.ad_win_err.value) == 0
    await FallingEdge(dut.clk)
    dut.ad_win_req.value = 0
    rdata, _, _ = await bench.access(0, 0)
    assert rdata == 0, "working set not reset"
    rdata, _, _ = await bench.access(0, 1)
    assert rdata == 0x7777
    await bench.idle(20)
    assert not bench.loads, "swap in flight survived reset"
    dut._log.info("reset checks passed")
