"""zm_tr model: cubic Farrow interpolator and the block-updated timing loop."""

from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

W = 8
HISTORY = 2 * W + 3
LATENCY = 12
# clocks from the last beat of a block on cd_* to its synth_valid strobe
UPDATE_LATENCY = 21
RST_GAIN = 0x0E08
RUN_FROM = 2
ONE_SIXTH = 10923
LOCK_BLOCKS = 16
GEAR_BLOCKS = 16
DELAY = {4: 2, 8: 2, 16: 3, 64: 7}

# frequency aid: blocks from a block's statistics to the update that uses its aid entry,
# CORDIC arctangents in 2^-16 turns, measurement length and the f units per angle unit
AID_AHEAD = {4: 1, 8: 1, 16: 2, 64: 6}
AID_SYNTH_BLOCKS = 4
AID_ATAN = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
AID_LEN = 32
AID_SCALE = 2500
AID_THR_SHIFT = 22

# word range (+/-400 ppm), integrator range beyond it, and the offset rate of its excess
F_MAX = (1 << 32) - 1
G_MAX = (1 << 33) - 1
RATE_SHIFT = 18

# word path compensation: offset units per block and word step (0.2048 in 2^-16), window depth
WORD_PHASE = 13422
PATH_WORDS = 32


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


def path_words(p, clocks):
    """Words M of the compensation window for a word path of `clocks` from synth_valid to cd_*."""
    block = 256 // p
    return clamp((clocks + 20 + block // 2) // block + 1 - DELAY[p], 0, PATH_WORDS)


def word_phase(word):
    """Offset units per block by which one word moves the sampling phase."""
    return (word * WORD_PHASE) >> 16


def phasor_angle(level, err):
    """Angle of level + j err in 2^-16 turns, by a vectoring CORDIC on the sums shifted by 4."""
    x = level >> 4
    y = err >> 4
    z = 0
    if x < 0:
        x, y, z = -x, -y, 0x8000
    for i, atan in enumerate(AID_ATAN):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + atan
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - atan
    return z & 0xFFFF


class FrequencyAid:
    """Measures the band-edge phasor's angle slope and gives one entry per block for the loop."""

    def __init__(self, p, ctrl):
        self.enabled = bool(fxp.field(ctrl, 1, 1))
        self.rounds_max = fxp.field(ctrl, 12, 4)
        self.threshold = fxp.field(ctrl, 24, 8) << AID_THR_SHIFT
        self.skip_len = AID_AHEAD[p] + DELAY[p] + AID_SYNTH_BLOCKS - 1
        self.preset_at = DELAY[p]
        self.mode = "measure" if self.enabled else "done"
        self.count = 0
        self.rounds = 0
        self.last = False
        self.previous = 0
        self.unwrapped = 0
        self.acc = 0

    def block(self, level, err):
        """Entry (active, load, phase, value) of one block's statistics."""
        if self.mode == "done":
            return (False, False, False, 0)
        angle = phasor_angle(level, err)
        if self.mode == "skip":
            # preset the offset from the phasor angle once the last correction has acted
            preset = self.last and self.count == self.preset_at
            self.count -= 1
            if self.count == 0:
                self.mode = "done" if self.last else "measure"
            return (True, False, preset, 2 * (angle - ((angle >> 15) << 16)) if preset else 0)
        k = self.count
        if k == 0:
            self.unwrapped = 0
            self.acc = 0
        else:
            diff = (angle - self.previous) & 0xFFFF
            self.unwrapped += diff - ((diff >> 15) << 16)
        self.previous = angle
        self.acc += self.unwrapped if k >= AID_LEN // 2 else -self.unwrapped
        self.count += 1
        if self.count < AID_LEN:
            return (True, False, False, 0)
        delta = -self.acc * AID_SCALE
        self.rounds += 1
        self.last = self.rounds >= self.rounds_max or abs(delta) < self.threshold
        self.mode = "skip"
        self.count = self.skip_len
        return (True, True, False, delta)


class TrModel(UnitModel):
    NAME = "tr"
    INPUTS = (
        "cd_valid", "cd_xi", "cd_xq", "cd_yi", "cd_yq", "cd_sb",
        "cm_pend_tr_gain", "cfg_tr_ctrl", "cfg_tr_path", "seq_state", "seq_clear",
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
        self.aid_ahead = AID_AHEAD[p]
        self.reset()

    def reset(self):
        self.time = 0
        self.history = np.zeros((4, HISTORY), dtype=np.int64)
        self.commit = CommitStage({"gain": RST_GAIN})
        self.slip_count = 0
        self.running = False
        self.lock_shown = None
        self.emit("slips", {"slips": 0})
        self.word = 0
        self.pending = deque()
        self.stop_loop(announce=False)

    def stop_loop(self, announce):
        # drop the updates still in the loop pipeline, then return the word to zero
        self.pending.clear()
        if announce and self.word:
            self.emit("synth", {"freq": 0})
        self.word = 0
        self.t = 0
        self.comp = 0
        self.window = 0
        self.phases = deque([0] * (PATH_WORDS + 1), maxlen=PATH_WORDS + 1)
        self.f = 0
        self.g = 0
        self.rate = 0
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
        self.aid = FrequencyAid(self.p, 0)
        self.aid_entries = deque()
        self.aid_active = False
        self.slipped = False
        self.show_lock()

    def acq(self, ctrl):
        """Acquisition gear, limited to 2 where the loop delay is long."""
        acq = fxp.field(ctrl, 4, 3)
        return min(acq, 2) if self.delay > 3 else acq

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
        acq = self.acq(ctrl)
        if self.gear is None:
            self.gear = acq
        kp = max(fxp.field(gain, 0, 5) - self.gear, 0)
        ki = max(fxp.field(gain, 8, 5) - 2 * self.gear, 0)
        rc = fxp.field(ctrl, 8, 4)

        # compensation change: the newest word enters the window and the oldest leaves it
        m = self.window
        d = self.phases[-1 - m] - self.phases[-1] if m else 0

        # aid entry of an earlier block, or the start entry
        self.aid_entries.append(self.aid.block(rho, eps))
        if self.block_index >= self.aid_ahead:
            active, load, phase, value = self.aid_entries.popleft()
        else:
            active, load, phase, value = (self.aid.enabled, False, False, 0)
        self.aid_active = active
        if active:
            step = (value if phase else 0) - self.rate + d
            total = self.g + (value if load else 0)
        else:
            step = clamp(eps >> kp, -32768, 32768) - self.rate + d
            recenter = ((self.t - self.comp) << 23) >> (ki + rc) if self.g == self.f else 0
            total = self.g - ((eps << 18) >> ki) - recenter
        g = clamp(total, -G_MAX - 1, G_MAX)
        f = clamp(total, -F_MAX - 1, F_MAX)
        t = self.t + step
        slip = False
        if t >= (W + 1) * 65536:
            t -= 2 * 65536
            slip = True
        elif t < -W * 65536:
            t += 2 * 65536
            slip = True
        self.rf = self.rf + ((rho - self.rf) >> 4)
        self.f, self.g, self.t = f, g, t
        self.comp += d
        self.phases.append(word_phase(f >> 16))
        self.rate = (g - f) >> RATE_SHIFT
        self.pending.append((self.time + UPDATE_LATENCY, (f >> 16) & ((1 << fxp.SYNTH_W) - 1)))
        self.offsets.append((t, slip))

        # lock and gear
        threshold = fxp.field(ctrl, 16, 8) * 2048
        if slip:
            self.slipped = True
        if active:
            self.lock_count = 0
        elif slip or self.rf < threshold // 2:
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
            self.gear = self.acq(ctrl)
            self.aid = FrequencyAid(self.p, ctrl)
            self.window = path_words(self.p, fxp.field(rec["cfg_tr_path"], 0, 10))
        self.running = run
        self.load_words(self.time)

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

    def load_words(self, until):
        """Strobe every loop update whose pipeline ends by clock `until`."""
        while self.pending and self.pending[0][0] <= until:
            self.word = self.pending.popleft()[1]
            self.emit("synth", {"freq": self.word})

    def flush(self):
        """Count the updates still in the loop pipeline as strobed."""
        self.load_words(float("inf"))

    def observe(self, stream, rec):
        if stream == "stream":
            return self.sample_event(self.sample_beat(rec, "tr", "tr_sb"))
        if stream == "synth":
            return {"freq": rec["synth_freq"]}
        if stream == "lock":
            return {"lock": rec["tr_lock"]}
        return {"slips": rec["tr_slip_count"]}
