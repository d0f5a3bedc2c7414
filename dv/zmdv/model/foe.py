"""zm_foe model: NCO derotation, coarse estimate and pilot-aided fine loop."""

from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

PHASE_W = 24
ANGLE_W = 16
CORDIC_W = 21
CORDIC_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
RUN_STATES = (4, 5, 6, 7, 8)
LOOP_DELAY = 31
TRN_LAG = 32
OUT_DELAY = 7
COARSE_DELAY = 9
ALIGN_DELAY = 4
# clocks from a pilot leaving to the lock count and flag it sets, and from a pilot
# leaving to the count that gates its aid, nine clocks on
LOCK_COUNT_DELAY = 11
LOCK_FLAG_DELAY = 12
AID_COUNT_DELAY = LOCK_COUNT_DELAY - 9
RST_GAIN = 0x0C06
LOCK_DROP = 8
# coherence of the lag-1 training sum needed for an update, in 1/4096
TRN_THRESH = 3072


def atan(x, y):
    """Vectoring CORDIC angle of (x, y), 16-bit two's complement, full turn 2^16."""
    x, y = int(x), int(y)
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, 32768
    for i, step in enumerate(CORDIC_TABLE):
        if y >= 0:
            x, y, angle = x + (y >> i), y - (x >> i), angle + step
        else:
            x, y, angle = x - (y >> i), y + (x >> i), angle - step
        x = int(fxp.wrap(x, CORDIC_W))
        y = int(fxp.wrap(y, CORDIC_W))
    return int(fxp.wrap(angle, ANGLE_W))


def approx_mag(re, im):
    """max(|re|, |im|) + floor(min(|re|, |im|) / 2)."""
    a, b = np.abs(np.asarray(re, dtype=np.int64)), np.abs(np.asarray(im, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def ref_quadrant(ref, lane):
    sign_i = (ref >> (2 * lane)) & 1
    sign_q = (ref >> (2 * lane + 1)) & 1
    return [[0, 3], [1, 2]][sign_i][sign_q]


def rotq(re, im, quad):
    """Multiply by (-j)^quad, negation saturating."""
    neg_re = fxp.sat(-fxp.i64(re), fxp.SW)
    neg_im = fxp.sat(-fxp.i64(im), fxp.SW)
    quad = np.asarray(quad) % 4
    out_re = np.select([quad == 0, quad == 1, quad == 2], [re, im, neg_re], neg_im)
    out_im = np.select([quad == 0, quad == 1, quad == 2], [im, neg_re, neg_im], re)
    return out_re, out_im


class FoeModel(UnitModel):
    NAME = "foe"
    INPUTS = (
        "sy_valid", "sy_xi", "sy_xq", "sy_yi", "sy_yq", "sy_tag",
        "sy_corr_valid", "sy_corr_re", "sy_corr_im",
        "cm_pend_foe_gain", "cfg_foe_ctrl", "seq_state", "seq_clear",
    )
    OUTPUTS = {
        "stream": ("fo_valid", ("fo_xi", "fo_xq", "fo_yi", "fo_yq", "fo_tag")),
        "freq": ("~fo_freq", ("fo_freq",)),
        "coarse": ("~fo_coarse_done", ("fo_coarse_done",)),
        "lock": ("~fo_lock", ("fo_lock",)),
    }
    LATENCY = OUT_DELAY

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.block_beats = max(1, fxp.BLK_LEN // p)
        self.aid_shift = p.bit_length() - 1 + 6
        self.reset()

    def reset(self):
        self.time = 0
        self.commit = CommitStage({"gain": RST_GAIN})
        self.number = 0
        self.leaving = deque()
        self.coarse_due = deque()
        self.shown = {}
        self.ran = False
        self.clear()

    def clear(self):
        self.base = 0
        self.freq = 0
        self.updates = {}
        self.lock_count = 0
        self.locked = 0
        self.prev_error = None
        self.align = 0
        self.align_due = deque()
        self.flag_trail = deque()
        self.flag_base = (0, 0)
        self.coarse_done = 0
        self.training = None
        self.coarse_due.clear()
        self.show("freq", 0)
        self.show("coarse", 0)

    def show(self, stream, value):
        if self.shown.get(stream) != value:
            self.shown[stream] = value
            self.emit(stream, {stream: value})

    def running(self, rec):
        return self.coarse_done and rec["seq_state"] in RUN_STATES and not fxp.field(rec["cfg_foe_ctrl"], 1, 1)

    def derotate(self, data):
        lanes = np.arange(self.p, dtype=np.int64)
        phase = (self.base + lanes * self.freq) & ((1 << PHASE_W) - 1)
        index = ((phase + (1 << 13)) >> 14) & 1023
        cos, sin = fxp.sincos(index)
        out = np.empty_like(data)
        for pol in range(2):
            out[2 * pol], out[2 * pol + 1] = fxp.cmul(data[2 * pol], data[2 * pol + 1], cos, -sin, 11, fxp.SW)
        return out

    def add_update(self, number, jump, dfreq):
        due = number + LOOP_DELAY
        old_jump, old_dfreq = self.updates.get(due, (0, 0))
        self.updates[due] = (old_jump + jump, old_dfreq + dfreq)

    def pilot_update(self, out, tag, number, gain, ctrl):
        xr, xi = (int(v) for v in rotq(out[0, 0], out[1, 0], ref_quadrant(tag.ref_x, 0)))
        yr, yi = (int(v) for v in rotq(out[2, 0], out[3, 0], ref_quadrant(tag.ref_y, 0) + self.align))
        error = atan(xr + yr, xi + yi)
        # turn Y by quarters towards X once they are more than a quarter turn apart
        wr = xr * yr + xi * yi
        wi = xi * yr - xr * yi
        if wr < 0:
            quarter = 2 if abs(wr) >= abs(wi) else (1 if wi >= 0 else 3)
            self.align_due.append((self.time + ALIGN_DELAY, (self.align - quarter) % 4))
        kp = fxp.field(gain, 0, 5)
        ki = fxp.field(gain, 8, 5)
        dfreq = (error * 256) >> (ki + 6)
        change = None if self.prev_error is None else int(fxp.wrap(error - self.prev_error, ANGLE_W))
        # frequency aid from the pilot-to-pilot change until the lock count is full
        if change is not None and self.seen(AID_COUNT_DELAY)[0] != 255:
            dfreq += (change * 256) >> self.aid_shift
        self.add_update(number, (error * 256) >> kp, dfreq)
        # count pilots whose error changed little since the last pilot
        if change is None:
            self.lock_count = 0
        elif abs(change) < fxp.field(ctrl, 8, 8) * 64:
            self.lock_count = min(self.lock_count + 1, 255)
        else:
            self.lock_count = max(self.lock_count - LOCK_DROP, 0)
        flag = self.flag_trail[-1][1][1] if self.flag_trail else self.flag_base[1]
        if self.lock_count >= fxp.field(ctrl, 16, 8):
            flag = 1
        elif self.lock_count == 0:
            flag = 0
        self.flag_trail.append((self.time, (self.lock_count, flag)))
        self.prev_error = error

    def seen(self, delay):
        """Lock count and flag as left by the pilots that left at least `delay` clocks ago."""
        while len(self.flag_trail) > 1 and self.flag_trail[1][0] <= self.time - LOCK_FLAG_DELAY:
            self.flag_base = self.flag_trail.popleft()[1]
        state = self.flag_base
        for time, value in self.flag_trail:
            if time <= self.time - delay:
                state = value
        return state

    def training_update(self, out, tag, number, ctrl, running):
        if tag.sof and tag.trn:
            self.training = {"next": 1, "q": []}
        elif self.training is not None and tag.trn and tag.beat == self.training["next"]:
            self.training["next"] += 1
        else:
            self.training = None
            return
        quads = np.array([[ref_quadrant(ref, lane) for lane in range(self.p)] for ref in (tag.ref_x, tag.ref_y)])
        beat_q = []
        for pol in range(2):
            re, im = rotq(out[2 * pol], out[2 * pol + 1], quads[pol])
            beat_q.append((fxp.i64(re) >> 4, fxp.i64(im) >> 4))
        self.training["q"].append(beat_q)
        if tag.beat != self.block_beats - 1:
            return
        q_re = np.stack([np.concatenate([b[pol][0] for b in self.training["q"]]) for pol in range(2)])
        q_im = np.stack([np.concatenate([b[pol][1] for b in self.training["q"]]) for pol in range(2)])
        self.training = None
        angles = []
        sums = []
        for lag in (1, TRN_LAG):
            cur_re, cur_im = q_re[:, lag:], q_im[:, lag:]
            old_re, old_im = q_re[:, :-lag], q_im[:, :-lag]
            d_re = (cur_re * old_re + cur_im * old_im) >> 6
            d_im = (cur_im * old_re - cur_re * old_im) >> 6
            total = fxp.wrap(np.array([d_re.sum(), d_im.sum()]), 18)
            angles.append(atan(total[0], total[1]))
            sums.append((total, d_re, d_im))
        # a training that does not correlate like one gives no update
        total, d_re, d_im = sums[0]
        energy = int(np.sum(approx_mag(d_re, d_im)))
        coherent = int(approx_mag(np.array(total[0]), np.array(total[1])))
        if coherent * 4096 <= TRN_THRESH * energy:
            return
        # the lag-1 angle picks the turn count of the lag-32 angle
        r1, r32 = angles
        turns = (TRN_LAG * r1 - r32 + (1 << (ANGLE_W - 1))) >> ANGLE_W
        dfreq = ((r32 + turns * (1 << ANGLE_W)) * ((1 << (PHASE_W - ANGLE_W)) // TRN_LAG)) % (1 << PHASE_W)
        # a locked loop takes only a residual of 1/256 Rs or more
        residual = int(fxp.wrap(int(dfreq), PHASE_W))
        small = -(1 << (PHASE_W - 8)) <= residual < 1 << (PHASE_W - 8)
        if running and fxp.field(ctrl, 0, 1) and not (small and self.seen(LOCK_FLAG_DELAY)[1]):
            self.add_update(number, 0, int(dfreq))

    def leave(self, rec):
        while self.leaving and self.leaving[0][0] + OUT_DELAY <= self.time:
            _, number, out, side, gain = self.leaving.popleft()
            tag = frame.Tag.decode(side, self.p)
            ctrl = rec["cfg_foe_ctrl"]
            running = self.running(rec)
            if tag.plt and running:
                self.pilot_update(out, tag, number, gain, ctrl)
            self.training_update(out, tag, number, ctrl, running)

    def clock(self, rec):
        t = self.time
        if rec["seq_clear"]:
            self.clear()
        while self.coarse_due and self.coarse_due[0][0] <= t:
            _, angle = self.coarse_due.popleft()
            self.freq = int(fxp.uwrap(angle * 256, PHASE_W))
            self.updates = {}
            self.lock_count = 0
            self.locked = 0
            self.prev_error = None
            self.align = 0
            self.align_due.clear()
            self.flag_trail.clear()
            self.flag_base = (0, 0)
            self.coarse_done = 1
        while self.align_due and self.align_due[0][0] <= t:
            self.align = self.align_due.popleft()[1]
        self.leave(rec)
        if rec["sy_valid"]:
            beat = self.symbol_beat(rec, "sy", "sy_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            gain = self.commit.beat(tag.token, {"gain": rec["cm_pend_foe_gain"]})["gain"]
            out = self.derotate(beat.data)
            self.emit("stream", self.symbol_event(frame.Beat(out, beat.side)))
            self.leaving.append((t, self.number, out, beat.side, gain))
            jump, dfreq = self.updates.pop(self.number, (0, 0))
            mask = (1 << PHASE_W) - 1
            self.base = (self.base + self.p * self.freq + jump) & mask
            self.freq = (self.freq + dfreq) & mask
            self.number += 1
        if rec["sy_corr_valid"]:
            corr_re = fxp.sfield(rec["sy_corr_re"], 0, 18)
            corr_im = fxp.sfield(rec["sy_corr_im"], 0, 18)
            self.coarse_due.append((t + COARSE_DELAY, atan(corr_re, corr_im)))
        self.show("freq", int(fxp.wrap(self.freq, PHASE_W)) & 0xFFFFFFFF)
        self.show("coarse", self.coarse_done)
        # the lock holds from LOCK_PILOTS counts until the count is empty
        if self.lock_count >= fxp.field(rec["cfg_foe_ctrl"], 16, 8):
            self.locked = 1
        elif self.lock_count == 0:
            self.locked = 0
        # fo_lock is a register on the flag and the run condition of the clock before
        self.show("lock", int(bool(self.ran and self.locked)))
        self.ran = self.running(rec)
        self.time += 1

    def observe(self, stream, rec):
        if stream == "stream":
            return self.symbol_event(self.symbol_beat(rec, "fo", "fo_tag"))
        return {stream: rec[{"freq": "fo_freq", "coarse": "fo_coarse_done", "lock": "fo_lock"}[stream]]}
