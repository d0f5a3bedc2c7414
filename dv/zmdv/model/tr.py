"""zm_tr model: cubic Farrow interpolator and the block-updated timing loop."""

from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

W = 8
HISTORY = 2 * W + 3
LATENCY = 12
RST_GAIN = 0x0E08
RUN_FROM = 2
ONE_SIXTH = 10923
LOCK_BLOCKS = 16
GEAR_BLOCKS = 16
DELAY = {4: 2, 8: 2, 16: 3, 64: 7}


def farrow(a, b, c, d, mu):
    """Cubic Lagrange interpolation at fraction mu / 256 between b and c."""
    h3 = (d - a) + 3 * (b - c)
    g2 = 3 * (a - 2 * b + c)
    g1 = 3 * (2 * c - b) - (2 * a + d)
    h2 = g2 + ((h3 * mu) >> 8)
    h1 = g1 + ((h2 * mu) >> 8)
    h0 = 6 * b + ((h1 * mu) >> 8)
    return fxp.sat((h0 * ONE_SIXTH + 32768) >> 16, fxp.SW)


def clamp(value, low, high):
    return max(low, min(high, int(value)))


class TrModel(UnitModel):
    NAME = "tr"
    INPUTS = (
        "cd_valid", "cd_xi", "cd_xq", "cd_yi", "cd_yq", "cd_sb",
        "cm_pend_tr_gain", "cfg_tr_ctrl", "seq_state", "seq_clear",
    )
    OUTPUTS = {
        "stream": ("tr_valid", ("tr_xi", "tr_xq", "tr_yi", "tr_yq", "tr_sb")),
        "synth": ("synth_valid", ("synth_freq",)),
        "lock": ("~tr_lock", ("tr_lock",)),
        "slips": ("~tr_slip_count", ("tr_slip_count",)),
    }
    LATENCY = LATENCY

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.block = 256 // p
        self.lanes = min(p // 2, 16)
        self.terms = 2 * self.lanes * self.block
        self.scale = fxp.clog2(self.terms) - 2
        self.delay = DELAY[p]
        self.reset()

    def reset(self):
        self.time = 0
        self.history = np.zeros((4, HISTORY), dtype=np.int64)
        self.commit = CommitStage({"gain": RST_GAIN})
        self.slip_count = 0
        self.running = False
        self.lock_shown = None
        self.emit("slips", {"slips": 0})
        self.stop_loop(announce=False)

    def stop_loop(self, announce):
        if announce and (self.f >> 16) & 0xFFFF:
            self.emit("synth", {"freq": 0})
        self.t = 0
        self.f = 0
        self.rf = 0
        self.lock = 0
        self.lock_count = 0
        self.gear_count = 0
        self.gear = None
        self.beat_in_block = 0
        self.block_index = 0
        self.sum_e = 0
        self.sum_r = 0
        # offsets (and slip flags) for the coming blocks, block b + D from the update of block b
        self.offsets = deque()
        self.current = (0, False)
        self.show_lock()

    def show_lock(self):
        if self.lock != self.lock_shown:
            self.lock_shown = self.lock
            self.emit("lock", {"lock": self.lock})

    def interpolate(self, data, offset):
        k = offset >> 16
        mu = (offset >> 8) & 0xFF
        joined = np.concatenate([self.history, data], axis=1)
        self.history = joined[:, -HISTORY:]
        # joined index of sample x[2Pn + j] is HISTORY + j
        m = HISTORY + np.arange(2 * self.p) + k - (W + 2)
        return farrow(joined[:, m - 1], joined[:, m], joined[:, m + 1], joined[:, m + 2], mu)

    def detect(self, y):
        i = np.arange(self.lanes)
        e = r = 0
        for pol in range(2):
            re, im = y[2 * pol], y[2 * pol + 1]
            y0r, y0i = re[2 * i], im[2 * i]
            y1r, y1i = re[2 * i + 1], im[2 * i + 1]
            y2r, y2i = re[2 * i + 2], im[2 * i + 2]
            e += int((y1r * (y0r - y2r) + y1i * (y0i - y2i)).sum())
            r += int((y0r * y0r + y0i * y0i - y1r * y1r - y1i * y1i).sum())
        return e, r

    def update(self, ctrl, gain):
        eps = self.sum_e >> self.scale
        rho = self.sum_r >> self.scale
        acq = fxp.field(ctrl, 4, 3)
        if self.gear is None:
            self.gear = acq
        kp = max(fxp.field(gain, 0, 5) - self.gear, 0)
        ki = max(fxp.field(gain, 8, 5) - 2 * self.gear, 0)
        rc = fxp.field(ctrl, 8, 4)
        step = clamp(eps >> kp, -32768, 32768)
        f = clamp(self.f - ((eps << 18) >> ki) - ((self.t << 23) >> (ki + rc)), -(1 << 31), (1 << 31) - 1)
        t = self.t + step
        slip = False
        if t >= (W + 1) * 65536:
            t -= 2 * 65536
            slip = True
        elif t < -W * 65536:
            t += 2 * 65536
            slip = True
        self.rf = self.rf + ((rho - self.rf) >> 4)
        self.f, self.t = f, t
        self.emit("synth", {"freq": (f >> 16) & 0xFFFF})
        self.offsets.append((t, slip))

        # lock and gear
        threshold = fxp.field(ctrl, 16, 8) * 2048
        if slip or self.rf < threshold // 2:
            self.lock = 0
            self.lock_count = 0
            self.gear = acq
            self.gear_count = 0
        else:
            if self.lock and self.gear:
                self.gear_count += 1
                if self.gear_count == GEAR_BLOCKS:
                    self.gear -= 1
                    self.gear_count = 0
            if self.rf >= threshold:
                if self.lock_count == LOCK_BLOCKS - 1:
                    self.lock = 1
                self.lock_count += 1
            else:
                self.lock_count = 0
        self.show_lock()

    def clock(self, rec):
        ctrl = rec["cfg_tr_ctrl"]
        run = bool(fxp.field(ctrl, 0, 1)) and rec["seq_state"] >= RUN_FROM and not rec["seq_clear"]
        if not run and self.running:
            self.stop_loop(announce=True)
        if run and not self.running:
            self.stop_loop(announce=False)
            self.gear = fxp.field(ctrl, 4, 3)
        self.running = run

        if rec["cd_valid"]:
            beat = self.sample_beat(rec, "cd", "cd_sb")
            fields = frame.sb_fields(beat.side)
            gain = self.commit.beat(fields["token"], {"gain": rec["cm_pend_tr_gain"]})["gain"]
            slip_beat = False
            if self.running and self.beat_in_block == 0:
                if self.block_index >= self.delay and self.offsets:
                    self.current = self.offsets.popleft()
                    slip_beat = self.current[1]
                else:
                    self.current = (0, False)
            offset = self.current[0] if self.running else 0
            y = self.interpolate(beat.data, offset)
            if slip_beat:
                self.slip_count = min(self.slip_count + 1, 0xFFFF)
                self.emit("slips", {"slips": self.slip_count})
            side = frame.sideband(fields["token"], int(slip_beat), fields["lane"])
            self.emit("stream", self.sample_event(frame.Beat(y, side)))
            if self.running:
                e, r = self.detect(y)
                self.sum_e += e
                self.sum_r += r
                self.beat_in_block += 1
                if self.beat_in_block == self.block:
                    self.update(ctrl, gain)
                    self.beat_in_block = 0
                    self.block_index += 1
                    self.sum_e = 0
                    self.sum_r = 0
        self.time += 1

    def observe(self, stream, rec):
        if stream == "stream":
            return self.sample_event(self.sample_beat(rec, "tr", "tr_sb"))
        if stream == "synth":
            return {"freq": rec["synth_freq"]}
        if stream == "lock":
            return {"lock": rec["tr_lock"]}
        return {"slips": rec["tr_slip_count"]}
