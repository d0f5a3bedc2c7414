"""zm_adapt bring-up: CMA acquires a 2x2 channel through an emulated zm_mimo."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from zmdv.sim import params_from_env

ADAPT_EN = 2
SEQ_CMA = 2
ONE = 16384
SYM = 1024
REG_LEAD = 12
ADAPT_CTRL_ADDR = {"BLOCK": 8, "FIR_EN": 16, "TRK_EN": 17, "ROT_EN": 18, "CENTER_EN": 19, "CONV": 24}


def pack(values, width):
    """Pack a sequence of signed integers, element 0 in the low bits."""
    mask = (1 << width) - 1
    out = 0
    for index, value in enumerate(values):
        out |= (int(value) & mask) << (index * width)
    return out


def unpack(bus, count, width):
    raw = int(bus)
    mask = (1 << width) - 1
    half = 1 << (width - 1)
    values = []
    for index in range(count):
        v = (raw >> (index * width)) & mask
        values.append(v - (1 << width) if v & half else v)
    return np.array(values, dtype=np.int64)


def sat12(v):
    return np.clip(np.round(v), -2048, 2047)


class Channel:
    """QPSK on both polarizations, T/2 samples, a polarization rotation and mild ISI."""

    def __init__(self, rng, theta, phi, qam=False):
        self.rng = rng
        self.qam = qam
        c, s = np.cos(theta), np.sin(theta)
        self.jones = np.array([[c, -s * np.exp(1j * phi)], [s * np.exp(-1j * phi), c]])
        self.last = self.symbols(2)

    def symbols(self, count):
        if self.qam:
            levels = self.rng.choice([-3, -1, 1, 3], size=(2, count, 2))
            return (levels[..., 0] + 1j * levels[..., 1]) / np.sqrt(10)
        bits = self.rng.integers(0, 2, size=(2, count, 2))
        return ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / np.sqrt(2)

    def beat(self, p):
        """2P complex T/2 samples per polarization for one beat."""
        stream = np.concatenate([self.last, self.symbols(p)], axis=1)
        self.last = stream[:, -2:]
        samples = np.zeros((2, 2 * p), dtype=complex)
        for k in range(p):
            current, previous, following = stream[:, k + 1], stream[:, k], stream[:, k + 2]
            samples[:, 2 * k] = current + 0.15 * previous
            samples[:, 2 * k + 1] = 0.5 * (current + following)
        return 0.8 * SYM * (self.jones @ samples)


class MimoModel:
    """Float stand-in for zm_mimo: rotation, T/2 FIR and tracker, loaded like the unit."""

    def __init__(self, p, ntaps, nadapt):
        self.p, self.n, self.nadapt = p, ntaps, nadapt
        self.c = (ntaps - 1) // 2
        self.taps = np.zeros((4, ntaps), dtype=complex)
        self.taps[0, self.c] = self.taps[3, self.c] = 1.0
        self.trk = np.eye(2, dtype=complex)
        self.rot = np.eye(2, dtype=complex)
        self.history = np.zeros((2, 4 * p + ntaps), dtype=complex)

    def load(self, dut):
        if int(dut.ad_taps_load.value):
            re = unpack(dut.ad_taps_re.value, 4 * self.n, 16)
            im = unpack(dut.ad_taps_im.value, 4 * self.n, 16)
            self.taps = ((re + 1j * im) / ONE).reshape(4, self.n)
        if int(dut.ad_trk_load.value):
            re = unpack(dut.ad_trk_re.value, 4, 16)
            im = unpack(dut.ad_trk_im.value, 4, 16)
            self.trk = ((re + 1j * im) / ONE).reshape(2, 2)
        if int(dut.ad_rot_load.value):
            re = unpack(dut.ad_rot_re.value, 4, 16)
            im = unpack(dut.ad_rot_im.value, 4, 16)
            self.rot = ((re + 1j * im) / ONE).reshape(2, 2)

    def beat(self, samples):
        """Output symbols and the regressors of the adaptation lanes."""
        p, n, c = self.p, self.n, self.c
        rotated = self.rot @ samples
        rotated = sat12(rotated.real) + 1j * sat12(rotated.imag)
        self.history = np.concatenate([self.history[:, 2 * p:], rotated], axis=1)
        base = self.history.shape[1] - 2 * p - 2 * ((c + 1) // 2)
        out = np.zeros((2, p), dtype=complex)
        regs = np.zeros((2, self.nadapt, n), dtype=complex)
        for k in range(p):
            centre = base + 2 * k
            window = self.history[:, centre - c:centre + c + 1][:, ::-1]
            fir_x = self.taps[0] @ window[0] + self.taps[1] @ window[1]
            fir_y = self.taps[2] @ window[0] + self.taps[3] @ window[1]
            fir = np.array([fir_x, fir_y])
            fir = sat12(fir.real) + 1j * sat12(fir.imag)
            y = self.trk @ fir
            out[:, k] = sat12(y.real) + 1j * sat12(y.imag)
            if k < self.nadapt:
                regs[:, k, :] = window
        return out, regs


@cocotb.test()
async def cma_acquires(dut):
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    nadapt = min(p, 16)
    beats = int(os.environ.get("ZM_BRINGUP_BEATS", "1500"))
    rng = np.random.default_rng(11)
    channel = Channel(rng, theta=0.6, phi=0.4)
    mimo = MimoModel(p, ntaps, nadapt)

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("rst_n", "mi_valid", "mi_tag", "mi_reg_valid", "fo_valid", "cp_pre_valid", "seq_clear",
                 "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift", "ad_win_req", "ad_win_we",
                 "ad_win_addr", "ad_win_wdata", "cm_pend_format"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = ntaps
    dut.cm_pend_mu.value = 0x8A86
    dut.cfg_ctrl.value = ADAPT_EN
    block = 0
    ctrl = 0x20 | (block << 8) | (1 << 16) | (1 << 17) | (1 << 18) | (16 << 24)
    dut.cfg_adapt_ctrl.value = ctrl
    dut.cfg_adapt_thr.value = 0x019A_0040
    dut.seq_state.value = SEQ_CMA
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    pending = []
    powers = []
    outputs = []
    converged_at = None
    dut._log.info("CMA bring-up: P=%d NTAPS=%d, %d beats, rotation 0.6 rad", p, ntaps, beats)
    for clock in range(beats + REG_LEAD + 40):
        await FallingEdge(dut.clk)
        if clock < beats:
            out, regs = mimo.beat(channel.beat(p))
            dut.mi_reg_valid.value = 1
            dut.mi_reg_xi.value = pack(regs[0].real.ravel(), 12)
            dut.mi_reg_xq.value = pack(regs[0].imag.ravel(), 12)
            dut.mi_reg_yi.value = pack(regs[1].real.ravel(), 12)
            dut.mi_reg_yq.value = pack(regs[1].imag.ravel(), 12)
            pending.append((clock + REG_LEAD, out))
        else:
            dut.mi_reg_valid.value = 0
        if pending and pending[0][0] == clock:
            _, out = pending.pop(0)
            dut.mi_valid.value = 1
            dut.mi_xi.value = pack(out[0].real, 12)
            dut.mi_xq.value = pack(out[0].imag, 12)
            dut.mi_yi.value = pack(out[1].real, 12)
            dut.mi_yq.value = pack(out[1].imag, 12)
            power = np.abs(out / SYM) ** 2
            powers.append(float(np.mean((power - 1.0) ** 2)))
            outputs.append(out / SYM)
        else:
            dut.mi_valid.value = 0
        await RisingEdge(dut.clk)
        mimo.load(dut)
        if converged_at is None and int(dut.ad_converged.value):
            converged_at = clock
        if clock % 500 == 0 and powers:
            err = int(dut.ad_err.value)
            dut._log.info("clock %5d: modulus error %.4f, ADAPT_ERR.POWER %d, COUNT %d", clock,
                          np.mean(powers[-100:]), err & 0xFFFF, (err >> 16) & 0xFF)

    start = float(np.mean(powers[:50]))
    end = float(np.mean(powers[-200:]))
    dut._log.info("modulus error: first 50 beats %.4f, last 200 beats %.4f, converged at clock %s",
                  start, end, converged_at)
    tail = np.concatenate(outputs[-200:], axis=1)
    cross = abs(np.vdot(tail[0], tail[1])) / np.sqrt(np.vdot(tail[0], tail[0]).real * np.vdot(tail[1], tail[1]).real)
    dut._log.info("correlation of the X and Y outputs over the last 200 beats: %.4f", cross)
    assert end < 0.25 * start, f"CMA did not reduce the modulus error: {start:.4f} -> {end:.4f}"
    assert end < 0.05, f"modulus error after acquisition too high: {end:.4f}"
    assert cross < 0.2, f"both outputs carry the same source (correlation {cross:.3f})"
    assert converged_at is not None and converged_at > 100, f"ad_converged rose at clock {converged_at}"


@cocotb.test()
async def blind_error_power(dut):
    """Constant symbols give the CMA error power computed by hand."""
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    nadapt = min(p, 16)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("rst_n", "mi_valid", "mi_tag", "mi_reg_valid", "fo_valid", "cp_pre_valid", "seq_clear",
                 "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift", "ad_win_req", "ad_win_we",
                 "ad_win_addr", "ad_win_wdata", "cm_pend_format"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = ntaps
    dut.cm_pend_mu.value = 0x8A86
    dut.cfg_ctrl.value = ADAPT_EN
    dut.cfg_adapt_ctrl.value = 0x20 | (16 << 24)
    dut.cfg_adapt_thr.value = 0x019A_0800
    dut.seq_state.value = SEQ_CMA
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    zeros = pack([0] * (nadapt * ntaps), 12)
    for level, expected in ((724, None), (512, None), (1024, None)):
        pw = 2 * level * level
        dq = max(-32768, min(32767, (1048576 - pw) >> 6))
        e = (level * dq + 8192) >> 14
        expected = ((2 * 2 * e * e) * nadapt) >> (1 + nadapt.bit_length() - 1 + 8)
        for _ in range(40):
            await FallingEdge(dut.clk)
            dut.mi_reg_valid.value = 1
            for name in ("mi_reg_xi", "mi_reg_xq", "mi_reg_yi", "mi_reg_yq"):
                getattr(dut, name).value = zeros
            dut.mi_valid.value = 1
            for name in ("mi_xi", "mi_xq", "mi_yi", "mi_yq"):
                getattr(dut, name).value = pack([level] * p, 12)
        await RisingEdge(dut.clk)
        power = int(dut.ad_err.value) & 0xFFFF
        dut._log.info("level %d: e %d, POWER %d, expected %d", level, e, power, expected)
        assert power == expected, f"level {level}: POWER {power}, expected {expected}"


@cocotb.test()
async def loop_latencies(dut):
    """One beat on each error path; its load strobes come at the specified clocks."""
    params = params_from_env()
    ntaps = params["NTAPS"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("rst_n", "mi_valid", "mi_tag", "mi_reg_valid", "fo_valid", "cp_pre_valid", "cp_pre_tag",
                 "seq_clear", "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift", "ad_win_req",
                 "ad_win_we", "ad_win_addr", "ad_win_wdata", "cm_pend_format"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = ntaps
    dut.cm_pend_mu.value = 0x8A86
    dut.cfg_ctrl.value = ADAPT_EN
    dut.cfg_adapt_ctrl.value = 0x20 | (1 << 16) | (1 << 17) | (1 << 18) | (16 << 24)
    dut.cfg_adapt_thr.value = 0x019A_0400
    dut.seq_state.value = SEQ_CMA
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)

    async def strobes(drive, clocks=30):
        """Drive one beat with drive(1)/drive(0) and record the clock of each load strobe."""
        seen = {}
        for clock in range(clocks):
            await FallingEdge(dut.clk)
            drive(1 if clock == 0 else 0)
            await RisingEdge(dut.clk)
            for name in ("ad_trk_load", "ad_taps_load", "ad_rot_load"):
                if int(getattr(dut, name).value) and name not in seen:
                    seen[name] = clock
        return seen

    def blind(value):
        dut.mi_valid.value = value
        for name in ("mi_xi", "mi_xq", "mi_yi", "mi_yq"):
            getattr(dut, name).value = pack([300] * params["P"], 12)

    seen = await strobes(blind)
    dut._log.info("blind beat on mi_* in clock 0: loads %s", seen)
    assert seen.get("ad_trk_load") == 9, f"tracker load at {seen.get('ad_trk_load')}, expected 9"
    assert seen.get("ad_taps_load") == 14, f"tap load at {seen.get('ad_taps_load')}, expected 14"
    assert seen.get("ad_rot_load") == 16, f"rotation load at {seen.get('ad_rot_load')}, expected 16"

    dut.seq_state.value = 7
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.fo_valid.value = 1
    await FallingEdge(dut.clk)
    dut.fo_valid.value = 0

    def decision(value):
        dut.cp_pre_valid.value = value

    seen = await strobes(decision)
    dut._log.info("decision beat on cp_pre_* in clock 0: loads %s", seen)
    assert seen.get("ad_taps_load") == 15, f"tap load at {seen.get('ad_taps_load')}, expected 15"
    assert "ad_trk_load" not in seen and "ad_rot_load" not in seen, "a decision beat moved a matrix"


@cocotb.test()
async def dd_follows_change(dut):
    """After CMA, the decision-directed error, rotated back from the cpr domain, follows a channel change."""
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    nadapt = min(p, 16)
    cma_beats = int(os.environ.get("ZM_BRINGUP_CMA_BEATS", "1000"))
    dd_beats = int(os.environ.get("ZM_BRINGUP_DD_BEATS", "1500"))
    fo_lead, cp_lead = 8, 30
    rng = np.random.default_rng(23)
    channel = Channel(rng, theta=0.6, phi=0.4)
    mimo = MimoModel(p, ntaps, nadapt)

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("rst_n", "mi_valid", "mi_tag", "mi_reg_valid", "fo_valid", "cp_pre_valid", "cp_pre_tag",
                 "seq_clear", "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift", "ad_win_req",
                 "ad_win_we", "ad_win_addr", "ad_win_wdata", "cm_pend_format"):
        getattr(dut, name).value = 0
    dut.cm_pend_taps.value = ntaps
    dut.cm_pend_mu.value = 0x8A86
    dut.cfg_ctrl.value = ADAPT_EN
    dut.cfg_adapt_ctrl.value = 0x20 | (1 << 16) | (16 << 24)
    dut.cfg_adapt_thr.value = 0x0040_0040
    dut.seq_state.value = SEQ_CMA
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    events = {}
    history = []
    carrier = np.zeros(2)
    dd_powers = []
    total = cma_beats + dd_beats
    dut._log.info("DD bring-up: %d CMA beats, then %d DD beats after a 0.1 rad rotation step", cma_beats, dd_beats)
    for clock in range(total + cp_lead + 40):
        await FallingEdge(dut.clk)
        if clock == cma_beats:
            # estimate the carrier phase of each output as a stand-in for zm_cpr, then switch to DD
            tail = np.concatenate(history[-200:], axis=1)
            for pol in range(2):
                carrier[pol] = (np.angle(np.mean(tail[pol] ** 4)) - np.pi) / 4
            channel = Channel(rng, theta=0.7, phi=0.4)
            dut.seq_state.value = 7
            dut._log.info("switch to DD at clock %d, carrier phases %s", clock, np.round(carrier, 3))
        for name in ("mi_valid", "mi_reg_valid", "fo_valid", "cp_pre_valid"):
            getattr(dut, name).value = 0
        if clock < total:
            out, regs = mimo.beat(channel.beat(p))
            dut.mi_reg_valid.value = 1
            dut.mi_reg_xi.value = pack(regs[0].real.ravel(), 12)
            dut.mi_reg_xq.value = pack(regs[0].imag.ravel(), 12)
            dut.mi_reg_yi.value = pack(regs[1].real.ravel(), 12)
            dut.mi_reg_yq.value = pack(regs[1].imag.ravel(), 12)
            events.setdefault(clock + REG_LEAD, []).append(("mi", out))
            nco = (97 * np.arange(nadapt) + 13 * clock) % 1024
            events.setdefault(clock + REG_LEAD + fo_lead, []).append(("fo", nco))
            events.setdefault(clock + REG_LEAD + cp_lead, []).append(("cp", (out, nco)))
        for kind, data in events.pop(clock, []):
            if kind == "mi":
                dut.mi_valid.value = 1
                dut.mi_xi.value = pack(data[0].real, 12)
                dut.mi_xq.value = pack(data[0].imag, 12)
                dut.mi_yi.value = pack(data[1].real, 12)
                dut.mi_yq.value = pack(data[1].imag, 12)
                history.append(data / SYM)
            elif kind == "fo":
                dut.fo_valid.value = 1
                dut.fo_phase.value = pack(data, 10)
            else:
                out, nco = data
                cpr = np.round(carrier / (2 * np.pi) * 1024).astype(int) % 1024
                z = np.zeros((2, p), dtype=complex)
                phases = []
                # the removed phase is split between the NCO report and the cpr report
                lane_phase = np.concatenate([nco, np.zeros(p - nadapt, dtype=int)])
                for pol in range(2):
                    z[pol] = out[pol] * np.exp(-2j * np.pi * cpr[pol] / 1024)
                    phases.append((cpr[pol] - lane_phase) % 1024)
                z = sat12(z.real) + 1j * sat12(z.imag)
                dut.cp_pre_valid.value = 1
                dut.cp_pre_xi.value = pack(z[0].real, 12)
                dut.cp_pre_xq.value = pack(z[0].imag, 12)
                dut.cp_pre_yi.value = pack(z[1].real, 12)
                dut.cp_pre_yq.value = pack(z[1].imag, 12)
                dut.cp_pre_phase_x.value = pack(phases[0], 10)
                dut.cp_pre_phase_y.value = pack(phases[1], 10)
        await RisingEdge(dut.clk)
        mimo.load(dut)
        err = int(dut.ad_err.value)
        if (err >> 24) & 3 == 3:
            dd_powers.append(err & 0xFFFF)
        if clock % 500 == 0 and history:
            dut._log.info("clock %5d: modulus error %.4f, ADAPT_ERR.POWER %d, MODE %d", clock,
                          np.mean([np.mean((np.abs(b) ** 2 - 1) ** 2) for b in history[-100:]]),
                          err & 0xFFFF, (err >> 24) & 3)

    assert len(dd_powers) > dd_beats // 2, "the decision-directed error never reached the FIR update"
    early = float(np.mean(dd_powers[:100]))
    late = float(np.mean(dd_powers[-200:]))
    dut._log.info("decision error POWER: first 100 DD blocks %.1f, last 200 %.1f", early, late)
    assert late < 0.5 * early, f"DD did not follow the channel change: POWER {early:.1f} -> {late:.1f}"
    assert late < 80, f"decision error power after tracking too high: {late:.1f}"


@cocotb.test()
async def rde_after_cma(dut):
    """16QAM: CMA opens the eye, then the radius-directed error drives the rings to zero error."""
    params = params_from_env()
    p, ntaps = params["P"], params["NTAPS"]
    nadapt = min(p, 16)
    cma_beats = int(os.environ.get("ZM_BRINGUP_CMA_BEATS", "1000"))
    rde_beats = int(os.environ.get("ZM_BRINGUP_RDE_BEATS", "1500"))
    rng = np.random.default_rng(31)
    channel = Channel(rng, theta=0.6, phi=0.4, qam=True)
    mimo = MimoModel(p, ntaps, nadapt)

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("rst_n", "mi_valid", "mi_tag", "mi_reg_valid", "fo_valid", "cp_pre_valid", "cp_pre_tag",
                 "seq_clear", "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift", "ad_win_req",
                 "ad_win_we", "ad_win_addr", "ad_win_wdata"):
        getattr(dut, name).value = 0
    dut.cm_pend_format.value = 1
    dut.cm_pend_taps.value = ntaps
    dut.cm_pend_mu.value = 0x8A86
    dut.cfg_ctrl.value = ADAPT_EN
    dut.cfg_adapt_ctrl.value = 0x20 | (1 << 16) | (1 << 17) | (1 << 18) | (16 << 24)
    dut.cfg_adapt_thr.value = 0x0040_0040
    dut.seq_state.value = SEQ_CMA
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    pending = []
    rings = np.array([0.2, 1.0, 1.8])
    ring_errors = []
    powers = {1: [], 2: []}
    total = cma_beats + rde_beats
    first = True
    dut._log.info("RDE bring-up: 16QAM, %d CMA beats, then %d RDE beats", cma_beats, rde_beats)
    for clock in range(total + REG_LEAD + 40):
        await FallingEdge(dut.clk)
        if clock == cma_beats:
            dut.seq_state.value = 6
        dut.mi_reg_valid.value = 0
        dut.mi_valid.value = 0
        dut.mi_tag.value = 0
        if clock < total:
            out, regs = mimo.beat(channel.beat(p))
            dut.mi_reg_valid.value = 1
            dut.mi_reg_xi.value = pack(regs[0].real.ravel(), 12)
            dut.mi_reg_xq.value = pack(regs[0].imag.ravel(), 12)
            dut.mi_reg_yi.value = pack(regs[1].real.ravel(), 12)
            dut.mi_reg_yq.value = pack(regs[1].imag.ravel(), 12)
            pending.append((clock + REG_LEAD, out))
        if pending and pending[0][0] == clock:
            _, out = pending.pop(0)
            dut.mi_valid.value = 1
            # the first beat carries a token, which commits the 16QAM format
            dut.mi_tag.value = 1 if first else 0
            first = False
            dut.mi_xi.value = pack(out[0].real, 12)
            dut.mi_xq.value = pack(out[0].imag, 12)
            dut.mi_yi.value = pack(out[1].real, 12)
            dut.mi_yq.value = pack(out[1].imag, 12)
            power = np.abs(out / SYM) ** 2
            ring_errors.append(float(np.mean(np.min(np.abs(power.ravel()[:, None] - rings[None, :]), axis=1))))
        await RisingEdge(dut.clk)
        mimo.load(dut)
        err = int(dut.ad_err.value)
        mode = (err >> 24) & 3
        if mode in powers:
            powers[mode].append(err & 0xFFFF)
        if clock % 500 == 0 and ring_errors:
            dut._log.info("clock %5d: ring distance %.4f, ADAPT_ERR.POWER %d, MODE %d", clock,
                          np.mean(ring_errors[-100:]), err & 0xFFFF, mode)

    cma_power = float(np.mean(powers[1][-100:]))
    rde_power = float(np.mean(powers[2][-100:]))
    ring = float(np.mean(ring_errors[-200:]))
    dut._log.info("POWER at the end of CMA %.1f, at the end of RDE %.1f, ring distance %.4f",
                  cma_power, rde_power, ring)
    assert len(powers[2]) > rde_beats // 2, "no RDE block was reported"
    assert rde_power < 0.2 * cma_power, f"RDE did not lower the error: {cma_power:.1f} -> {rde_power:.1f}"
    assert ring < 0.05, f"outputs are not on the 16QAM rings: mean distance {ring:.4f}"
