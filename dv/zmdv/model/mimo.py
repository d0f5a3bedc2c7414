"""zm_mimo model: rotation, alignment window, butterfly FIR and tracker."""

import bisect
from collections import deque

import numpy as np

from . import frame, fxp
from .adapt import start_taps
from .base import UnitModel

# stage offsets from the input clock
STAGE_ALIGN = 5
STAGE_FIR = 6
STAGE_TRK = 13
STAGE_OUT = 18

IDENTITY_RE = np.array([fxp.TAP_ONE, 0, 0, fxp.TAP_ONE], dtype=np.int64)


def matrix_apply(m_re, m_im, x_re, x_im, y_re, y_im):
    """2x2 complex matrix on (x, y), exact products, one rounding per output."""
    out = []
    for row in (0, 2):
        acc_re = m_re[row] * x_re - m_im[row] * x_im + m_re[row + 1] * y_re - m_im[row + 1] * y_im
        acc_im = m_re[row] * x_im + m_im[row] * x_re + m_re[row + 1] * y_im + m_im[row + 1] * y_re
        out.append(fxp.round_sat(acc_re, 14, fxp.SW))
        out.append(fxp.round_sat(acc_im, 14, fxp.SW))
    return out


class LoadLog:
    """Sets loaded at clock ends; the set in use in clock t is the last loaded before t."""

    def __init__(self, initial):
        self.clocks = [-1]
        self.values = [initial]

    def load(self, t, value):
        self.clocks.append(t)
        self.values.append(value)

    def at(self, t):
        return self.values[bisect.bisect_right(self.clocks, t - 1) - 1]

    def trim(self, t):
        keep = bisect.bisect_right(self.clocks, t - 1) - 1
        if keep > 0:
            del self.clocks[:keep]
            del self.values[:keep]


def window_constants(p, ntaps):
    centre = (ntaps - 1) // 2
    ahead = (4 * p - 4 + centre) // (2 * p)
    behind = (centre + 2 * p - 1) // (2 * p)
    return centre, ahead, behind, ahead + 1 + behind


class MimoModel(UnitModel):
    NAME = "mimo"
    INPUTS = (
        "tr_valid", "tr_xi", "tr_xq", "tr_yi", "tr_yq", "tr_sb",
        "cm_pend_taps", "sy_shift", "sy_shift_req",
        "ad_taps_re", "ad_taps_im", "ad_taps_load", "ad_taps_mark",
        "ad_trk_re", "ad_trk_im", "ad_trk_load",
        "ad_rot_re", "ad_rot_im", "ad_rot_load",
    )
    OUTPUTS = {
        "stream": ("mi_valid", ("mi_xi", "mi_xq", "mi_yi", "mi_yq", "mi_tag", "mi_shift")),
        "reg": ("mi_reg_valid", ("mi_reg_xi", "mi_reg_xq", "mi_reg_yi", "mi_reg_yq")),
    }
    LATENCY = STAGE_OUT

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.centre, self.ahead, self.behind, self.span = window_constants(p, ntaps)
        self.nadapt = min(p, 16)
        lanes = np.arange(p)[:, None]
        taps = np.arange(ntaps)[None, :]
        # window sample index of lane k, tap n for shift zero
        self.base_index = 2 * p * self.behind + 2 * lanes + self.centre - taps
        self.reset()

    def reset(self):
        p, n = self.p, self.ntaps
        self.time = 0
        taps_re = np.zeros((4, n), dtype=np.int64)
        taps_re[0] = start_taps(p, n)
        taps_re[3] = start_taps(p, n)
        zero4 = np.zeros(4, dtype=np.int64)
        self.rot = LoadLog((IDENTITY_RE.copy(), zero4.copy()))
        self.taps = LoadLog((taps_re, np.zeros((4, n), dtype=np.int64), 0))
        self.trk = LoadLog((IDENTITY_RE.copy(), zero4.copy()))
        self.window = deque(
            [np.zeros((4, 2 * p), dtype=np.int64) for _ in range(self.span)], maxlen=self.span
        )
        self.sides = deque([0] * (self.ahead + 1), maxlen=self.ahead + 1)
        self.requests = []
        self.shift = 0
        self.pending = deque()
        self.held_token = None
        self.formed = 0
        self.active_taps = self.ntaps
        self.mark_loads = []

    def unpack_set(self, rec, prefix, count):
        return (
            fxp.unpack(rec[f"{prefix}_re"], count, fxp.TAP_W),
            fxp.unpack(rec[f"{prefix}_im"], count, fxp.TAP_W),
        )

    def take_loads(self, rec, t):
        if rec.get("ad_rot_load"):
            self.rot.load(t, self.unpack_set(rec, "ad_rot", 4))
        if rec.get("ad_taps_load"):
            re, im = self.unpack_set(rec, "ad_taps", 4 * self.ntaps)
            mark = int(rec.get("ad_taps_mark", 0))
            self.taps.load(t, (re.reshape(4, -1), im.reshape(4, -1), mark))
            if mark:
                self.mark_loads.append(t)
        if rec.get("ad_trk_load"):
            self.trk.load(t, self.unpack_set(rec, "ad_trk", 4))
        if rec.get("sy_shift_req"):
            self.requests.append((t, int(rec["sy_shift"])))

    def rotate(self, data, t):
        m_re, m_im = self.rot.at(t)
        return np.stack(matrix_apply(m_re, m_im, data[0], data[1], data[2], data[3]))

    def form(self, u, window, sides, pend_taps, primed=True):
        """Output event of the beat that entered in clock u."""
        p, c = self.p, self.centre
        tag = frame.Tag()

        # alignment shift and its mark
        align = u + STAGE_ALIGN
        due = [r for r in self.requests if r[0] <= align]
        if due:
            self.shift = due[-1][1]
            self.requests = [r for r in self.requests if r[0] > align]
            tag.mark = 1
        s = self.shift

        # token placement
        lane0_side = frame.sb_fields(sides[0])
        tag.slip = lane0_side["slip"]
        if self.held_token is not None:
            tag.token, tag.moved = 1, 1
            self.held_token = None
        if lane0_side["token"]:
            lane = lane0_side["lane"]
            if s == lane:
                tag.token = 1
            elif s > lane:
                tag.token, tag.moved = 1, 1
            else:
                self.held_token = lane
        if tag.token:
            self.active_taps = min(pend_taps, self.ntaps)

        # tap set and active count
        fir = u + STAGE_FIR
        taps_re, taps_im, _ = self.taps.at(fir)
        # The first beat that uses a marked set carries one mark, however many marked sets it skipped.
        # A dropped look-ahead beat never reaches the FIR, so it leaves the mark pending.
        used = [load for load in self.mark_loads if load + 1 <= fir]
        if used and primed:
            tag.mark = 1
            self.mark_loads = [load for load in self.mark_loads if load + 1 > fir]
        half = self.active_taps // 2
        active = np.abs(np.arange(self.ntaps) - c) <= half
        taps_re = np.where(active, taps_re, 0)
        taps_im = np.where(active, taps_im, 0)

        # windowed samples for every lane and tap
        samples = np.concatenate(list(window), axis=1)
        index = self.base_index + 2 * s
        xr, xi, yr, yi = (samples[row][index] for row in range(4))
        regs = [part[: self.nadapt] for part in (xr, xi, yr, yi)]

        # butterfly FIR
        outs = []
        for row in (0, 2):
            ar, ai = taps_re[row], taps_im[row]
            br, bi = taps_re[row + 1], taps_im[row + 1]
            acc_re = (xr * ar - xi * ai + yr * br - yi * bi).sum(axis=1)
            acc_im = (xr * ai + xi * ar + yr * bi + yi * br).sum(axis=1)
            outs.append(fxp.round_sat(acc_re, 14, fxp.SW))
            outs.append(fxp.round_sat(acc_im, 14, fxp.SW))

        # tracker
        m_re, m_im = self.trk.at(u + STAGE_TRK)
        out = np.stack(matrix_apply(m_re, m_im, *outs))

        event = {bus: out[k] for k, bus in enumerate(frame.BUS_NAMES)}
        event.update(tag.fields())
        event["shift"] = s
        reg_event = {f"reg_{bus}": regs[k].reshape(-1) for k, bus in enumerate(frame.BUS_NAMES)}
        return event, reg_event

    def process(self, t):
        while self.pending and self.pending[0][0] + STAGE_TRK < t:
            u, window, sides, pend_taps = self.pending.popleft()
            # the first look-ahead beats after reset give no output beat
            primed = self.formed >= self.ahead
            event, reg_event = self.form(u, window, sides, pend_taps, primed)
            if primed:
                self.emit("reg", reg_event)
                self.emit("stream", event)
            self.formed += 1
        oldest = self.pending[0][0] if self.pending else t
        for log in (self.rot, self.taps, self.trk):
            log.trim(oldest)

    def clock(self, rec):
        t = self.time
        self.process(t)
        if rec["tr_valid"]:
            beat = self.sample_beat(rec, "tr", "tr_sb")
            self.window.append(self.rotate(beat.data, t))
            self.sides.append(beat.side)
            self.pending.append((t, tuple(self.window), tuple(self.sides), int(rec["cm_pend_taps"])))
        self.take_loads(rec, t)
        self.time += 1

    def flush(self):
        self.process(self.time + STAGE_TRK + 1)

    def observe(self, stream, rec):
        if stream == "stream":
            event = self.symbol_event(self.symbol_beat(rec, "mi", "mi_tag"))
            event["shift"] = rec["mi_shift"]
            return event
        count = self.nadapt * self.ntaps
        return {f"reg_{bus}": fxp.unpack(rec[f"mi_reg_{bus}"], count, fxp.SW) for bus in frame.BUS_NAMES}
