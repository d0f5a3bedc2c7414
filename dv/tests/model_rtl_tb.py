"""Unit RTL against its transaction model through the boundary checker.

Random traffic with bubbles, rare tokens and control pulses is driven into
one unit, every port is probed once per clock, and boundary.check replays
the inputs through the model. A reset in mid-traffic splits the run.
"""

import os
import pickle
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from zmdv import boundary
from zmdv.model import chain, frame, fxp
from zmdv.sim import params_from_env

CLOCKS = int(os.environ.get("ZM_MODEL_CLOCKS", "600"))
# registers the units run with, the reset values but with CTRL.ADAPT_EN set so that zm_adapt owns the taps
UNIT_CONFIG = {"cfg_ctrl": 0x0000_0003}
# clocks from a regressor export to its beat at the mimo output, the foe output and the cpr output before the hold
ADAPT_LEAD = {"mi": 12, "fo": 20, "cp_pre": 42}
# adapt clocks with coherent inputs, after the mid-run reset, and the clock from which their turn reverses
COHERENT_START = 2 * CLOCKS // 3 + 10
COHERENT_REVERSE = CLOCKS - 200
# adapt thresholds and FIR blocks by part of the run, (first clock, ADAPT_THR, ADAPT_CTRL.BLOCK by round of
# the state walk). The reset thresholds come first, and most QPSK decision blocks are above their DD_THR.
# Later a DD_THR of 3072 passes every decision block of the random symbols, so that COUNT can run past
# 128 / 2^b under the decision error in a long CPR to LOCKED stretch. The coherent clocks have no reseed,
# swap, clear or ADAPT_EN drop, which restart COUNT, and there the block changes with each round.
ADAPT_PARTS = ((0, 0x019A_0400, (0,)), (CLOCKS // 3, 0x0C00_0500, (2,)), (COHERENT_START, 0x0C00_0400, (0, 2)))


class Restarts:
    """Sequencer restarts for demap: LOCKED, then FRAME, CMA or WAIT, then DD and LOCKED again.

    A restart follows the 64th to 70th pilot since DD was entered, so one
    block of the reset K = 6 has ended and its reciprocal may still be
    running, or its last error power may still be in flight.
    """

    STATES = (3, 3, 2, 1)

    def __init__(self, rng):
        self.rng = rng
        self.flush()

    def flush(self):
        self.state = 8
        self.pilots = 0
        self.limit = self.draw_limit()
        self.left = 0

    def draw_limit(self):
        return int(self.rng.choice([64, 64, 65, 66, 70]))

    def beat(self, tag):
        if self.state in (7, 8) and tag.plt:
            self.pilots += 1

    def clock(self):
        if self.state == 8 and self.pilots >= self.limit:
            self.state = int(self.rng.choice(self.STATES))
            self.left = int(self.rng.integers(2, 60))
        elif self.state not in (7, 8):
            self.left -= 1
            if self.left <= 0:
                self.state = 7
                self.pilots = 0
                self.limit = self.draw_limit()
                self.left = int(self.rng.integers(30, 200))
        elif self.state == 7:
            self.left -= 1
            if self.left <= 0:
                self.state = 8
        return self.state


class StateWalk:
    """Sequencer states for adapt: CMA to LOCKED in order, each held 30 to 90 clocks, then back to CMA or
    FRAME, on every other round through IDLE for 5 to 20 clocks as when CTRL.SEQ_EN is cleared.

    Every FIR error kind, RDE step and rate weight is then met, and so are
    the clocks at which each of them changes, with beats still in flight.
    Every second round turns between CPR and DD every five clocks for the
    time of RDE, so that up to P = 8 pilots seen in CPR reach the FIR as
    decision errors.
    """

    ORDER = (2, 3, 4, 5, 6, 7, 8)
    IDLE = 0
    CPR, RDE, DD = 5, 6, 7

    def __init__(self, rng):
        self.rng = rng
        self.index = 0
        self.left = self.dwell()
        self.idle = 0
        self.rounds = 0

    def dwell(self):
        return int(self.rng.integers(30, 91))

    def clock(self):
        if self.idle > 0:
            self.idle -= 1
            return self.IDLE
        self.left -= 1
        if self.left <= 0:
            self.index = (self.index + 1) % len(self.ORDER)
            if self.index == 0:
                self.rounds += 1
                self.index = int(self.rng.integers(0, 2))
                if self.rng.random() < 0.5:
                    self.idle = int(self.rng.integers(5, 21))
            self.left = self.dwell()
        state = self.ORDER[self.index]
        if state == self.RDE and self.rounds % 2:
            return self.DD if self.left // 5 % 2 else self.CPR
        return state


class Stimulus:
    """Random per-clock inputs of one unit, with a frame-tagged symbol stream where it needs one."""

    def __init__(self, unit, p, ntaps, nphases, rng):
        self.unit, self.p, self.ntaps, self.nphases = unit, p, ntaps, nphases
        self.rng = rng
        self.beat = 0
        self.config = chain.reset_config(p)
        self.config.update(UNIT_CONFIG, cm_pend_taps=ntaps, cm_pend_nphase=nphases)
        self.config["seq_state"] = {"cpr": 8, "demap": 8, "foe": 5, "sync": 8, "mon": 8}.get(unit, 2)
        self.later = {}
        self.restart = Restarts(rng) if unit == "demap" else None
        self.walk = StateWalk(rng) if unit == "adapt" else None
        if unit == "adapt":
            self.config["cfg_adapt_thr"] = ADAPT_PARTS[0][1]
        self.restart_at = None

    def flush(self):
        """Drop the beats in flight, as a reset of the whole chain does."""
        self.later = {}
        if self.restart:
            self.restart.flush()

    def adapt_beat(self, clock, valid, token):
        """Schedule one beat through the chain: regressors now, then mimo, foe and cpr in that order."""
        nadapt = min(self.p, 16)
        rng = self.rng
        rec = {"mi_reg_valid": valid}
        if valid:
            regressors = self.lanes(nadapt * self.ntaps)
            outputs = self.lanes(self.p)
            turn = self.coherent_turn(clock)
            if turn:
                regressors, outputs = self.coherent(nadapt, turn)
            rec.update({f"mi_reg_{b}": v for b, v in zip(frame.BUS_NAMES, regressors)})
            tag = self.symbol_tag(token)
            mimo = {"mi_valid": 1, "mi_tag": tag}
            mimo.update({f"mi_{b}": v for b, v in zip(frame.BUS_NAMES, outputs)})
            foe = {"fo_valid": 1, "fo_phase": fxp.pack(rng.integers(0, 1024, nadapt), 10)}
            cpr = {"cp_pre_valid": 1, "cp_pre_tag": tag,
                   "cp_pre_phase_x": fxp.pack(rng.integers(0, 1024, self.p), 10),
                   "cp_pre_phase_y": fxp.pack(rng.integers(0, 1024, self.p), 10)}
            cpr.update({f"cp_pre_{b}": v for b, v in zip(frame.BUS_NAMES, self.lanes(self.p))})
            for stage, fields in (("mi", mimo), ("fo", foe), ("cp_pre", cpr)):
                self.later.setdefault(clock + ADAPT_LEAD[stage], {}).update(fields)
        rec.update({"mi_valid": 0, "mi_tag": 0, "fo_valid": 0, "cp_pre_valid": 0, "cp_pre_tag": 0})
        rec.update(self.later.pop(clock, {}))
        return rec

    def adapt_part(self, clock, adapt_ctrl):
        """ADAPT_THR and ADAPT_CTRL of one clock, with the thresholds and block of its part of the run."""
        _, threshold, blocks = [part for part in ADAPT_PARTS if part[0] <= clock][-1]
        block = blocks[self.walk.rounds % len(blocks)]
        return {"cfg_adapt_thr": threshold, "cfg_adapt_ctrl": (adapt_ctrl & ~(7 << 8)) | (block << 8)}

    @staticmethod
    def coherent_turn(clock):
        """+1 or -1 in the late clocks of an adapt run whose Y outputs are the X regressor turned by +j or -j."""
        if COHERENT_START <= clock < COHERENT_REVERSE:
            return 1
        if clock >= COHERENT_REVERSE:
            return -1
        return 0

    def coherent(self, nadapt, turn):
        """One regressor sample v for every X tap and lane and Y output lanes turn * j * v, so that the rotation
        gradient keeps its sign and drives the rate sums to their limit, then back from it."""
        v = self.rng.integers(300, 701, 2) * self.rng.choice([-1, 1], 2)
        count = nadapt * self.ntaps
        y = self.rng.integers(-700, 701, (2, count))
        regressors = [fxp.pack(np.full(count, v[0]), fxp.SW), fxp.pack(np.full(count, v[1]), fxp.SW),
                      fxp.pack(y[0], fxp.SW), fxp.pack(y[1], fxp.SW)]
        x = self.rng.integers(-700, 701, (2, self.p))
        outputs = [fxp.pack(x[0], fxp.SW), fxp.pack(x[1], fxp.SW),
                   fxp.pack(np.full(self.p, -turn * v[1]), fxp.SW), fxp.pack(np.full(self.p, turn * v[0]), fxp.SW)]
        return regressors, outputs

    def lanes(self, count, width=fxp.SW, scale=700):
        high = min(scale, (1 << (width - 1)) - 1)
        return [fxp.pack(self.rng.integers(-high, high + 1, count), width) for _ in range(4)]

    def symbol_tag(self, token):
        tag = frame.frame_tag(self.p, 0, self.beat % (fxp.SF_LEN // self.p), fxp.SEED_X, fxp.SEED_Y)
        tag.token = token
        self.beat += 1
        if self.restart:
            self.restart.beat(tag)
        return tag.encode(self.p)

    def clock(self, clock):
        rng = self.rng
        rec = dict(self.config)
        valid = int(rng.random() < 0.8)
        token = int(valid and rng.random() < 0.02)
        if token:
            self.config["cm_pend_format"] = int(rng.integers(0, 2))
            self.config["cm_pend_cd_bank"] = 0
            # adapt also meets active counts below the smallest build, which pick the short start rows
            counts = [3, 5, 7, 9, self.ntaps] if self.unit == "adapt" else [7, 9, self.ntaps]
            self.config["cm_pend_taps"] = int(rng.choice(counts))
            # restart soon after a short count takes effect, which loads its own start row
            if self.unit == "adapt" and self.config["cm_pend_taps"] < 7:
                self.restart_at = clock + 40
            self.config["cm_pend_nphase"] = int(rng.choice([16, self.nphases]))
            rec.update({k: self.config[k] for k in ("cm_pend_format", "cm_pend_taps", "cm_pend_nphase")})
        lane = int(rng.integers(0, self.p))
        unit = self.unit
        if self.restart:
            rec["seq_state"] = self.restart.clock()
        if self.walk:
            rec["seq_state"] = self.walk.clock()
        if unit == "ingress":
            buses = self.lanes(2 * self.p, fxp.ADC_W, 127)
            rec.update({"adc_valid": valid, "cm_tok": token, "cm_tok_lane": lane})
            rec.update({f"adc_{b}": v for b, v in zip(frame.BUS_NAMES, buses)})
        elif unit in ("cdeq", "tr", "mimo"):
            prefix = boundary.MODELS[unit].INPUTS[0].split("_")[0]
            buses = self.lanes(2 * self.p)
            rec.update({f"{prefix}_valid": valid, f"{prefix}_sb": frame.sideband(token=token, lane=lane)})
            rec.update({f"{prefix}_{b}": v for b, v in zip(frame.BUS_NAMES, buses)})
            if unit == "mimo":
                rec.update({"sy_shift": lane, "sy_shift_req": int(rng.random() < 0.01),
                            "ad_taps_load": 0, "ad_taps_mark": 0, "ad_trk_load": 0})
                if rng.random() < 0.02:
                    rec.update({"ad_taps_load": 1, "ad_taps_mark": int(rng.random() < 0.5),
                                "ad_taps_re": fxp.pack(rng.integers(-4000, 4000, 4 * self.ntaps), 16),
                                "ad_taps_im": fxp.pack(rng.integers(-4000, 4000, 4 * self.ntaps), 16)})
                if rng.random() < 0.02:
                    rec.update({"ad_trk_load": 1, "ad_trk_re": fxp.pack(rng.integers(8000, 16384, 4), 16),
                                "ad_trk_im": fxp.pack(rng.integers(-3000, 3000, 4), 16)})
        else:
            prefix = {"sync": "mi", "foe": "sy", "cpr": "fo", "demap": "cp", "mon": "cp", "adapt": "mi"}[unit]
            if unit == "adapt":
                rec.update(self.adapt_beat(clock, valid, token))
            else:
                buses = self.lanes(self.p)
                rec[f"{prefix}_valid"] = valid
                rec[f"{prefix}_tag"] = self.symbol_tag(token) if valid else 0
                rec.update({f"{prefix}_{b}": v for b, v in zip(frame.BUS_NAMES, buses)})
            if unit == "cpr":
                rec.update({"sy_quad_valid": int(rng.random() < 0.01), "sy_quad_x": lane & 3, "sy_quad_y": 3 - (lane & 3)})
            if unit == "foe":
                strobe = int(rng.random() < 0.005)
                rec.update({"sy_corr_valid": strobe, "sy_corr_re": int(rng.integers(-60000, 60000)) & 0xFFFFFFFF,
                            "sy_corr_im": int(rng.integers(-60000, 60000)) & 0xFFFFFFFF})
            if unit == "mon":
                rec.update({"adc_valid": int(rng.random() < 0.9), "ig_stat_valid": int(rng.random() < 0.01),
                            "ig_power_x": int(rng.integers(0, 1 << 22)), "ig_power_y": int(rng.integers(0, 1 << 22)),
                            "ig_clip_x": int(rng.integers(0, 100)), "ig_clip_y": int(rng.integers(0, 100)),
                            "sy_frame_miss": int(rng.random() < 0.01), "sy_frame_ok": int(rng.random() < 0.01),
                            "cp_uncorrectable": int(rng.random() < 0.002), "cfg_mon_watchdog": 6})
            if unit == "adapt" and self.coherent_turn(clock):
                rec.update({"seq_reseed": 0, "sy_swap_req": 0, "seq_clear": 0})
            elif unit == "adapt" and clock == self.restart_at:
                rec.update({"seq_reseed": 0, "sy_swap_req": 0, "seq_clear": 1})
            elif unit == "adapt":
                rec.update({"seq_reseed": int(rng.random() < 0.005), "sy_swap_req": int(rng.random() < 0.005),
                            "seq_clear": int(rng.random() < 0.003)})
                # turn TRK_EN over now and then, which changes the rate weight before DD
                if rng.random() < 0.004:
                    self.config["cfg_adapt_ctrl"] ^= 1 << 17
                    rec["cfg_adapt_ctrl"] = self.config["cfg_adapt_ctrl"]
                # drop ROT_EN or ADAPT_EN for a clock, which clears the rate sums
                if rng.random() < 0.01 and not self.coherent_turn(clock):
                    rec["cfg_adapt_ctrl"] = self.config["cfg_adapt_ctrl"] & ~(1 << 18)
                if rng.random() < 0.003 and not self.coherent_turn(clock):
                    rec["cfg_ctrl"] = self.config["cfg_ctrl"] & ~2
            if unit == "adapt":
                rec.update(self.adapt_part(clock, rec["cfg_adapt_ctrl"]))
        return rec


async def drive_and_check(dut, unit):
    params = params_from_env()
    p = params["P"]
    ntaps = params.get("NTAPS", 15)
    nphases = params.get("NPHASES", 32)
    seed = int(os.environ.get("ZM_SEED", "1"))
    rng = np.random.default_rng(seed)
    stimulus = Stimulus(unit, p, ntaps, nphases, rng)
    model = boundary.MODELS[unit](p, ntaps, nphases)
    inputs = [n for n in model.INPUTS if hasattr(dut, n)]

    def idle():
        for name in inputs:
            getattr(dut, name).value = 0
        for name, value in stimulus.config.items():
            if name in inputs:
                getattr(dut, name).value = value

    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    dut.rst_n.value = 0
    idle()
    for _ in range(4):
        await RisingEdge(dut.clk)
    probe = boundary.Probe(dut, [unit], p, ntaps, nphases).start()
    reset_at = random.Random(seed).randrange(CLOCKS // 3, 2 * CLOCKS // 3)
    state = stimulus.config["seq_state"]
    dut._log.info(f"{unit}: {CLOCKS} clocks of random traffic, reset at clock {reset_at}")
    for clock in range(CLOCKS):
        await RisingEdge(dut.clk)
        in_reset = reset_at <= clock < reset_at + 3
        dut.rst_n.value = 0 if clock < 2 or in_reset else 1
        rec = stimulus.clock(clock)
        if (stimulus.restart or stimulus.walk) and rec["seq_state"] != state:
            dut._log.info(f"{unit}: seq_state {state} to {rec['seq_state']} at clock {clock}")
            state = rec["seq_state"]
        # Upstream units share the reset, so only the ADC side can be valid while it is low.
        if clock < 2 or in_reset:
            stimulus.flush()
            for name in rec:
                if name.endswith("_valid") and name != "adc_valid":
                    rec[name] = 0
        for name in inputs:
            if name in rec:
                getattr(dut, name).value = rec[name]
        if clock % 200 == 0:
            dut._log.info(f"{unit}: clock {clock}")
    await RisingEdge(dut.clk)
    probe.stop()
    dump = os.environ.get("ZM_MODEL_DUMP")
    if dump:
        with open(dump, "wb") as handle:
            pickle.dump(probe.records, handle)
    if probe.missing:
        dut._log.info(f"{unit}: ports not on the unit, left out: {', '.join(probe.missing)}")
    mismatch, summary = boundary.check(unit, probe.records[1:], p, ntaps, nphases)
    dut._log.info(f"{unit}: events compared {summary}")
    assert mismatch is None, str(mismatch)
    assert sum(summary.values()) > 0, "nothing was compared"


@cocotb.test()
async def model_against_rtl(dut):
    """Every output event of the unit equals its model's."""
    await drive_and_check(dut, os.environ["ZM_MODEL_UNIT"])
