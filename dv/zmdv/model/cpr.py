"""zm_cpr model: blind phase search, unwrap, quadrant references and hold."""

import math
from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

REF_STATES = (5, 6, 7, 8)
QUARTER = 256
# slip score of the lock rule
SCORE_STEP = 8
SCORE_MAX = 63


def quad_of_signs(sign_i, sign_q):
    """Quadrant (I sign, Q sign): (0,0) 0, (1,0) 1, (1,1) 2, (0,1) 3."""
    sign_i = np.asarray(sign_i)
    sign_q = np.asarray(sign_q)
    return np.where(sign_q == 0, np.where(sign_i == 0, 0, 1), np.where(sign_i == 1, 2, 3))


def rotate_table(re, im, phase):
    """Remove a table phase: zm_cmul(r, cos - j sin) with SHIFT 11, 12-bit out."""
    cos, sin = fxp.sincos(phase)
    return fxp.cmul(re, im, cos, -sin, 11, fxp.SW)


def rotate_quarters(re, im, turns):
    """Multiply by (-j)^turns, negation saturating."""
    turns = np.asarray(turns) % 4
    neg_re = fxp.sat(-re, fxp.SW)
    neg_im = fxp.sat(-im, fxp.SW)
    out_re = np.select([turns == 0, turns == 1, turns == 2], [re, im, neg_re], neg_im)
    out_im = np.select([turns == 0, turns == 1, turns == 2], [im, neg_re, neg_im], re)
    return out_re, out_im


def slice_levels(y, fmt):
    """Nearest level of a dimension in the beat's format."""
    if fmt == frame.FMT_QPSK:
        return np.where(y >= 0, frame.QPSK_LEVEL, -frame.QPSK_LEVEL)
    level = np.where(np.abs(y) < 648, frame.QAM_INNER, frame.QAM_OUTER)
    return np.where(y >= 0, level, -level)


def distances(re, im, fmt, nphases):
    """d for every test phase: arrays (NPHASES, lanes)."""
    phases = (np.arange(nphases) * QUARTER // nphases)[:, None]
    yr, yi = rotate_table(re[None, :], im[None, :], phases)
    qr = np.minimum(np.abs(yr - slice_levels(yr, fmt)), 1023) >> 3
    qi = np.minimum(np.abs(yi - slice_levels(yi, fmt)), 1023) >> 3
    return qr * qr + qi * qi


class CprModel(UnitModel):
    NAME = "cpr"
    INPUTS = (
        "fo_valid", "fo_xi", "fo_xq", "fo_yi", "fo_yq", "fo_tag",
        "cm_pend_format", "cm_pend_nphase", "sy_quad_x", "sy_quad_y", "sy_quad_valid",
        "cfg_cpr_ctrl", "seq_state", "seq_clear",
    )
    OUTPUTS = {
        "stream": ("cp_valid", ("cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag")),
        "uncorrectable": ("cp_uncorrectable", ()),
        "lock": ("~cp_lock", ("cp_lock",)),
    }

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.look = -(-16 // p)
        self.hold_len = 2 * fxp.BLK_LEN // p
        lat_p = math.ceil(math.log2(p) / 2)
        lat_a = math.ceil(math.log2(nphases) / 2)
        self.LATENCY = 16 + lat_p + lat_a + self.look + self.hold_len
        # clocks from the input of a beat to its window stage, and from the
        # window stage of beat m + look to the unwrap stages and the hold entry of beat m
        self.window_delay = 7 + lat_p
        self.index_delay = 3 + lat_a
        self.quarter_delay = 4 + lat_a + lat_p
        self.entry_delay = 8 + lat_a
        self.skip_until = 0
        self.reset()

    def reset(self):
        self.last_rec = None
        self.time = 0
        self.commit = CommitStage({"format": frame.FMT_QPSK, "nphase": self.nphases})
        self.beats = deque()
        self.base = 0
        self.next_estimate = 0
        self.arrived = 0
        self.arrival_clock = []
        self.windowed = 0
        self.to_index = deque()
        self.to_quarter = deque()
        self.ready = deque()
        self.hold = deque()
        self.quad_pending = None
        self.epoch = 0
        self.slips = 0
        self.uncorr = 0
        self.lock = None
        self.clear_loops()

    def clear_loops(self):
        self.carry_a = np.zeros(2, dtype=np.int64)
        self.carry_u = np.zeros(2, dtype=np.int64)
        self.off = np.zeros(2, dtype=np.int64)
        self.symbol = 0
        self.open_start = np.zeros(2, dtype=np.int64)
        self.anchor = np.zeros(2, dtype=np.int64)
        self.clear_lock()

    def clear_lock(self):
        self.resolved = 0
        self.set_lock(0)
        self.agree = 0
        self.quad_pending = None
        self.score = np.zeros(2, dtype=np.int64)
        self.last_err = np.zeros(2, dtype=np.int64)
        self.last_valid = np.zeros(2, dtype=bool)

    def clear_hold(self):
        """seq_clear at the hold entry: offsets, open symbols and lock state."""
        self.off[:] = 0
        self.anchor[:] = 0
        self.open_start[:] = self.symbol
        self.clear_lock()

    def set_lock(self, value):
        if value != self.lock:
            self.emit("lock", {"lock": value})
        self.lock = value

    # window estimate of beat m, once beat m + look has arrived
    def estimate(self, ctrl):
        m = self.next_estimate
        first = m - self.look
        parts = []
        for k in range(first, m + self.look + 1):
            entry = self.beats[k - self.base] if 0 <= k - self.base < len(self.beats) else None
            if entry is None or k < self.epoch:
                parts.append(np.zeros((2, self.nphases, self.p), dtype=np.int64))
            else:
                parts.append(entry["d"])
        d = np.concatenate(parts, axis=2)
        half = max(1, fxp.field(ctrl, 0, 4))
        csum = np.concatenate([np.zeros((2, self.nphases, 1), dtype=np.int64), np.cumsum(d, axis=2)], axis=2)
        centre = self.look * self.p + np.arange(self.p)
        sums = csum[:, :, centre + half + 1] - csum[:, :, centre - half]
        entry = self.beats[m - self.base]
        count = entry["nphase"]
        subset = (np.arange(self.nphases) * count) % self.nphases == 0
        masked = np.where(subset[None, :, None], sums, np.iinfo(np.int64).max)
        a = masked.argmin(axis=1)

        data = entry["data"]
        phase = a * QUARTER // self.nphases
        zr = np.empty((2, self.p), dtype=np.int64)
        zi = np.empty((2, self.p), dtype=np.int64)
        for pol in range(2):
            zr[pol], zi[pol] = rotate_table(data[2 * pol], data[2 * pol + 1], phase[pol])
        self.next_estimate += 1
        return {"a": a, "zr": zr, "zi": zi, "tag": entry["tag"], "side": entry["side"], "index": m}

    def unwrap_index(self, est):
        """First unwrap stage: jumps against the last estimate."""
        a = est["a"]
        prev = np.concatenate([self.carry_a[:, None], a[:, :-1]], axis=1)
        diff = a - prev
        half_n = self.nphases // 2
        jump = np.where(diff > half_n, -1, np.where(diff < -half_n, 1, 0))
        self.carry_a = a[:, -1].copy()
        est["jump"] = jump

    def unwrap_quarter(self, est):
        """Second unwrap stage: quarter counts with the carry from the previous beat."""
        u = (self.carry_u[:, None] + np.cumsum(est["jump"], axis=1)) % 4
        self.carry_u = u[:, -1].copy()
        est["u"] = u
        est["v"] = (est["a"] + self.nphases * u) % (4 * self.nphases)

    def enter_hold(self, beat, rec, ctrl):
        state_ok = rec["seq_state"] in REF_STATES
        tag = beat["tag"]
        p = self.p
        applied = False
        if self.quad_pending is not None and state_ok and not self.lock:
            quads = np.array(self.quad_pending, dtype=np.int64)
            for held in self.hold:
                held["t"] += quads[:, None]
            self.off = (self.off + quads) % 4
            self.quad_pending = None
            self.resolved = 1
            self.agree = 0
            self.last_valid[:] = False
            applied = True
            if fxp.field(ctrl, 8, 4) == 0:
                self.set_lock(1)

        beat["t"] = np.zeros((2, p), dtype=np.int64)
        beat["start"] = self.symbol
        self.hold.append(beat)
        ref_lane = None
        if tag.trn:
            ref_lane = p - 1
        elif tag.plt:
            ref_lane = 0
        errors = np.zeros(2, dtype=np.int64)
        used = np.zeros(2, dtype=bool)
        # a training reference decides nothing under the lock that stands as its beat enters
        locked_training = bool(tag.trn) and bool(self.lock) and not applied
        for lane in range(p):
            index = self.symbol + lane
            for pol in range(2):
                beat["t"][pol, lane] = beat["u"][pol, lane] + self.off[pol]
            if lane != ref_lane:
                continue
            for pol in range(2):
                ref = tag.ref_x if pol == 0 else tag.ref_y
                qref = quad_of_signs((ref >> (2 * lane)) & 1, (ref >> (2 * lane + 1)) & 1)
                z_sign_i = int(beat["zr"][pol, lane] < 0)
                z_sign_q = int(beat["zi"][pol, lane] < 0)
                qz = quad_of_signs(z_sign_i, z_sign_q)
                errors[pol] = (qz - beat["t"][pol, lane] - qref) % 4
                # a reference far off its diagonal is not used on this polarization
                zr = abs(int(beat["zr"][pol, lane]))
                zi = abs(int(beat["zi"][pol, lane]))
                used[pol] = state_ok and not locked_training and 4 * min(zr, zi) >= max(zr, zi)
            self.reference(errors, used, index, beat["v"][:, lane], ctrl, applied)
        self.symbol += p
        if len(self.hold) > self.hold_len + 1:
            raise RuntimeError("cpr model: hold overflow")
        if len(self.hold) == self.hold_len + 1:
            self.leave(self.hold.popleft())

    def reference(self, errors, used, index, phase, ctrl, applied):
        locked = bool(self.lock) and not applied
        no_corr = fxp.field(ctrl, 16, 1)

        calm = (self.score <= fxp.field(ctrl, 24, 6)).all()
        changed = self.last_valid & (errors != self.last_err)
        step = np.where(changed, np.minimum(self.score + SCORE_STEP, SCORE_MAX), np.maximum(self.score - 1, 0))
        self.score = np.where(used, step, self.score)
        self.last_err = np.where(used, errors, self.last_err)
        self.last_valid |= used
        if locked:
            uncorr = False
            for pol in range(2):
                if not used[pol]:
                    continue
                error = int(errors[pol])
                if error in (1, 3):
                    self.slips = min(self.slips + 1, 255)
                    if not no_corr:
                        self.correct(pol, error, index, int(phase[pol]))
                        self.off[pol] = (self.off[pol] + error) % 4
                elif error == 2:
                    uncorr = True
            if uncorr:
                self.emit("uncorrectable", {})
                self.uncorr = min(self.uncorr + 1, 255)
                self.set_lock(0)
                self.resolved = 0
        elif not applied and self.resolved and used.all():
            self.agree = min(self.agree + 1, 15) if (errors == 0).all() else 0
            if self.agree >= fxp.field(ctrl, 8, 4) and calm:
                self.set_lock(1)
        self.open_start[used] = index + 1
        self.anchor[used] = phase[used]

    def wrap(self, value):
        """Phase difference modulo a full turn, from -2 NPHASES to 2 NPHASES - 1."""
        turn = 4 * self.nphases
        return (np.asarray(value) + turn // 2) % turn - turn // 2

    def correct(self, pol, error, index, phase):
        """Correct the open symbols after the last one on the anchor side of the midpoint."""
        span = int(self.wrap(phase - self.anchor[pol]))
        start = self.open_start[pol]
        for held in self.hold:
            lanes = held["start"] + np.arange(self.p)
            side = 2 * self.wrap(held["v"][pol] - self.anchor[pol]) - span
            near = ((span > 0) & (side < 0)) | ((span < 0) & (side > 0))
            near &= (lanes >= self.open_start[pol]) & (lanes <= index)
            if near.any():
                start = max(start, int(lanes[near].max()) + 1)
        for held in self.hold:
            lanes = held["start"] + np.arange(self.p)
            hit = (lanes >= start) & (lanes <= index)
            held["t"][pol] += np.where(hit, error, 0)

    def leave(self, beat):
        out = np.empty((4, self.p), dtype=np.int64)
        for pol in range(2):
            out[2 * pol], out[2 * pol + 1] = rotate_quarters(beat["zr"][pol], beat["zi"][pol], beat["t"][pol])
        event = self.symbol_event(frame.Beat(out, beat["side"]))
        if beat["index"] < self.skip_until:
            event["_skip"] = True
        self.emit("stream", event)

    def flush(self):
        """Let every estimated beat enter the hold, as further clocks would."""
        rec = self.last_rec
        if rec is None:
            return
        self.windowed = self.arrived
        while self.next_estimate + self.look < self.windowed:
            self.to_index.append((0, self.estimate(rec["cfg_cpr_ctrl"])))
        for _, est in self.to_index:
            self.unwrap_index(est)
            self.to_quarter.append((0, est))
        self.to_index.clear()
        for _, est in self.to_quarter:
            self.unwrap_quarter(est)
            self.ready.append((0, est))
        self.to_quarter.clear()
        while self.ready:
            _, beat = self.ready.popleft()
            self.enter_hold(beat, rec, rec["cfg_cpr_ctrl"])

    def clock(self, rec):
        t = self.time
        self.last_rec = rec
        ctrl = rec["cfg_cpr_ctrl"]
        state_ok = rec["seq_state"] in REF_STATES

        # Every stage works on the beat it holds in this clock with the state
        # of the previous clock, and seq_clear then resets that state.
        while self.ready and self.ready[0][0] <= t:
            _, beat = self.ready.popleft()
            self.enter_hold(beat, rec, ctrl)
        while self.to_quarter and self.to_quarter[0][0] <= t:
            _, est = self.to_quarter.popleft()
            self.unwrap_quarter(est)
            self.ready.append((t + self.entry_delay - self.quarter_delay, est))
        while self.to_index and self.to_index[0][0] <= t:
            _, est = self.to_index.popleft()
            self.unwrap_index(est)
            self.to_quarter.append((t + self.quarter_delay - self.index_delay, est))

        # Outputs whose window or hold spans a clear are undefined, so they are not compared.
        if rec["seq_clear"]:
            self.carry_a[:] = 0
            self.carry_u[:] = 0
            self.clear_hold()
            while self.windowed < self.arrived and self.arrival_clock[self.windowed] + self.window_delay <= t:
                self.windowed += 1
            self.epoch = self.windowed
            self.skip_until = self.arrived + self.look + self.hold_len + 2
        elif not state_ok:
            self.clear_lock()
        elif rec["sy_quad_valid"] and not self.lock:
            self.quad_pending = (rec["sy_quad_x"], rec["sy_quad_y"])

        # window decisions for the beats that reach the window stage
        while self.windowed < self.arrived and self.arrival_clock[self.windowed] + self.window_delay <= t:
            self.windowed += 1
        while self.next_estimate + self.look < self.windowed:
            est = self.estimate(ctrl)
            self.to_index.append((t + self.index_delay, est))
        while len(self.beats) > 1 and self.base < self.next_estimate - self.look:
            self.beats.popleft()
            self.base += 1

        if rec["fo_valid"]:
            beat = self.symbol_beat(rec, "fo", "fo_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            pending = {"format": rec["cm_pend_format"], "nphase": rec["cm_pend_nphase"]}
            active = self.commit.beat(tag.token, pending)
            d = np.stack([
                distances(beat.data[2 * pol], beat.data[2 * pol + 1], active["format"], self.nphases)
                for pol in range(2)
            ])
            if not self.beats:
                self.base = self.arrived
            self.beats.append({"data": beat.data, "side": beat.side, "tag": tag, "d": d,
                               "nphase": active["nphase"]})
            self.arrival_clock.append(t)
            self.arrived += 1
        self.time += 1

    def observe(self, stream, rec):
        if stream == "stream":
            return self.symbol_event(self.symbol_beat(rec, "cp", "cp_tag"))
        if stream == "lock":
            return {"lock": rec["cp_lock"]}
        return {}
