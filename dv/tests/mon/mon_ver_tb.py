"""zm_mon against its model: random measurement traffic, captures, triggers and window reads."""

import os
import pickle

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from zmdv import boundary
from zmdv.model import chain, frame, fxp
from zmdv.model import mon as mon_model
from zmdv.sim import params_from_env

CLOCKS = int(os.environ.get("ZM_MON_CLOCKS", "12000"))
QPSK_LEVEL = 724
QAM_LEVEL = 972


class Traffic:
    """Per-clock inputs of zm_mon with frame-tagged cpr output beats and a capture host."""

    def __init__(self, p, rng, symbol_rate=0.8, noise=150):
        self.p = p
        self.rng = rng
        self.rows = mon_model.CAP_ENTRIES // (2 * p)
        self.beats_per_frame = fxp.SF_LEN // p
        self.sf = 0
        self.beat = 0
        self.symbol_rate = symbol_rate
        self.noise = noise
        self.format = 0
        self.pending_format = 0
        self.config = chain.reset_config(p)
        self.config.update(cfg_mon_los=0x0040_0020, cfg_mon_watchdog=40, cfg_mon_lol=0x0002_3003,
                           cfg_mon_meas=0x0000_0000, cfg_mon_cap_ctrl=0, seq_state=8, cm_pend_format=0)
        self.freq = 0x0012_3456
        self.window_left = 0
        self.window_rec = {}
        self.clock = 0

    def reference(self, tag, lanes, level):
        out = np.zeros((4, lanes), dtype=np.int64)
        for pol, ref in enumerate((tag.ref_x, tag.ref_y)):
            for lane in range(lanes):
                for part in range(2):
                    out[2 * pol + part, lane] = -level if (ref >> (2 * lane + part)) & 1 else level
        return out

    def symbol_beat(self, rec):
        rng = self.rng
        token = int(rng.random() < 0.003)
        if token:
            self.pending_format = int(rng.integers(0, 2))
            rec["cm_pend_format"] = self.pending_format
            self.config["cm_pend_format"] = self.pending_format
        # a rare jump of the beat counter stands for a rebase in zm_sync
        if rng.random() < 0.0002:
            self.beat = int(rng.integers(0, self.beats_per_frame))
        tag = frame.frame_tag(self.p, self.sf, self.beat, fxp.SEED_X, fxp.SEED_Y)
        tag.token = token
        tag.slip = int(rng.random() < 0.002)
        if token:
            self.format = self.pending_format
        level = QAM_LEVEL if self.format else QPSK_LEVEL
        data = rng.integers(-1000, 1001, (4, self.p))
        if tag.trn or tag.plt:
            lanes = self.p if tag.trn else 1
            data[:, :lanes] = self.reference(tag, lanes, level) + rng.integers(-self.noise, self.noise + 1, (4, lanes))
            if tag.trn and rng.random() < 0.3:
                data[int(rng.integers(0, 4)), int(rng.integers(0, self.p))] *= -1
        rec["cp_valid"] = 1
        rec["cp_tag"] = tag.encode(self.p)
        for k, bus in enumerate(frame.BUS_NAMES):
            rec[f"cp_{bus}"] = fxp.pack(fxp.sat(data[k], fxp.SW), fxp.SW)
        self.beat += 1
        if self.beat == self.beats_per_frame:
            self.beat = 0
            self.sf = (self.sf + 1) & 0xFFFF

    def host(self, rec):
        """Capture commands, configuration changes and window reads."""
        rng = self.rng
        if self.window_left:
            rec.update(self.window_rec)
            self.window_left -= 1
            return
        roll = rng.random()
        if roll < 0.004:
            enables = int(rng.integers(0, 16)) << 4
            pre = int(rng.choice([0, 1, 5, 40, self.rows - 2, self.rows - 1, self.rows, 511]))
            self.config["cfg_mon_cap_ctrl"] = int(rng.integers(0, 2)) | enables | (pre << 16)
        elif roll < 0.008:
            rec["cfg_mon_cap_cmd"] = int(rng.choice([1, 1, 1, 3, 2, 4, 5, 6]))
        elif roll < 0.012:
            rec["cfg_mon_cap_cmd"] = 2
        elif roll < 0.05:
            self.window_rec = {"mo_win_req": 1, "mo_win_we": int(rng.random() < 0.1),
                               "mo_win_addr": int(rng.integers(0, mon_model.CAP_ENTRIES)),
                               "mo_win_wdata": int(rng.integers(0, 1 << 32))}
            rec.update(self.window_rec)
            self.window_left = mon_model.WINDOW_CLOCKS
        elif roll < 0.0505:
            self.config["cfg_mon_meas"] = int(rng.random() < 0.3) | (int(rng.random() < 0.3) << 8)

    def next(self):
        rng = self.rng
        rec = dict(self.config)
        rec.update(cfg_mon_cap_cmd=0, mo_win_req=0, mo_win_we=0, mo_win_addr=0, mo_win_wdata=0,
                   cp_valid=0, cp_tag=0, sy_corr_valid=0, dm_tok=0, seq_clear=0, cp_uncorrectable=0)
        for bus in frame.BUS_NAMES:
            rec[f"cp_{bus}"] = 0

        # raw ADC lanes, with a stretch without beats now and then, and dead stretches of
        # zero, low or saturated samples for the dead input check
        quiet = (self.clock // 1500) % 4 == 3 and self.clock % 1500 < 60
        rec["adc_valid"] = int(not quiet and rng.random() < 0.85)
        dead = (self.clock // 700) % 4 if self.clock % 700 < 50 else 0
        for bus in frame.BUS_NAMES:
            if dead == 1:
                samples = np.zeros(2 * self.p, dtype=np.int64)
            elif dead == 2:
                samples = rng.integers(-2, 3, 2 * self.p)
            elif dead == 3:
                samples = np.where(rng.random(2 * self.p) < 0.6, rng.choice([-128, 127], 2 * self.p),
                                   rng.integers(-128, 128, 2 * self.p))
            else:
                samples = rng.integers(-128, 128, 2 * self.p)
            rec[f"adc_{bus}"] = fxp.pack(samples, fxp.ADC_W)

        # ingress statistics, frame checks, sequencer and frequency
        rec.update(ig_stat_valid=int(rng.random() < 0.01), ig_power_x=int(rng.integers(0, 1 << 14)),
                   ig_power_y=int(rng.integers(1 << 12, 1 << 16)), ig_clip_x=int(rng.integers(0, 80)),
                   ig_clip_y=int(rng.integers(0, 70)), sy_frame_miss=int(rng.random() < 0.004),
                   sy_frame_ok=int(rng.random() < 0.002), cp_uncorrectable=int(rng.random() < 0.0005),
                   dm_tok=int(rng.random() < 0.001), sy_corr_valid=int(rng.random() < 0.002))
        if rng.random() < 0.001:
            self.config["seq_state"] = int(rng.choice([2, 5, 7, 8, 8]))
            rec["seq_state"] = self.config["seq_state"]
        if rng.random() < 0.05:
            self.freq = (self.freq + int(rng.integers(-300, 301))) & 0xFF_FFFF
        if rng.random() < 0.001:
            self.freq = int(rng.integers(0, 1 << 24))
        rec["fo_freq"] = self.freq

        # cpr output beats, and a clear that can meet one
        if rng.random() < self.symbol_rate:
            self.symbol_beat(rec)
        rec["seq_clear"] = int(rng.random() < 0.25 / self.beats_per_frame)
        self.host(rec)
        self.clock += 1
        return rec


async def drive_and_check(dut):
    params = params_from_env()
    p = params["P"]
    seed = int(os.environ.get("ZM_SEED", "1"))
    rng = np.random.default_rng(seed)
    traffic = Traffic(p, rng)
    model = mon_model.MonModel(p)
    inputs = [name for name in list(model.INPUTS) + list(mon_model.MEAS_INPUTS) if hasattr(dut, name)]
    absent = [name for name in list(model.INPUTS) + list(mon_model.MEAS_INPUTS) if not hasattr(dut, name)]
    assert not absent, f"zm_mon lacks the ports {absent}"

    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    probe = boundary.Probe(dut, ["mon"], p).start()
    reset_at = int(rng.integers(2 * CLOCKS // 3, 3 * CLOCKS // 4))
    dut._log.info(f"mon: {CLOCKS} clocks of traffic at P={p}, reset at clock {reset_at}")
    for clock in range(CLOCKS):
        await RisingEdge(dut.clk)
        in_reset = clock < 2 or reset_at <= clock < reset_at + 3
        dut.rst_n.value = 0 if in_reset else 1
        rec = traffic.next()
        if in_reset:
            rec.update(cp_valid=0, cfg_mon_cap_cmd=0, mo_win_req=0)
            traffic.window_left = 0
        for name in inputs:
            getattr(dut, name).value = rec[name]
        if clock % 2000 == 0:
            dut._log.info(f"mon: clock {clock}")
    await RisingEdge(dut.clk)
    probe.stop()
    dump = os.environ.get("ZM_MON_DUMP")
    if dump:
        with open(dump, "wb") as handle:
            pickle.dump(probe.records, handle)
    mismatch, summary, model = mon_model.check(probe.records[1:], p)
    dut._log.info(f"mon: events compared {summary}")
    assert mismatch is None, str(mismatch)
    for stream in ("snr", "ber", "freq", "cap_state", "window"):
        assert summary[stream] > 0, f"no {stream} event compared"
    reads = sum(1 for event in model.expect["window"] if not event["err"])
    dut._log.info(f"mon: {reads} window reads of a record in the last reset segment")
    assert reads > 0, "no window read of a complete record"


@cocotb.test()
async def model_against_rtl(dut):
    """Every output and register of zm_mon equals its model's, clock for clock where the specification says so."""
    await drive_and_check(dut)
