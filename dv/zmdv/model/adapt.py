"""zm_adapt model: working coefficient set, tap window, row operations, pushes and the three loops."""

import math
from collections import deque

import numpy as np

from . import fxp
from .base import UnitModel
from .commit import CommitStage
from .frame import Tag

OP_CLEAR, OP_RESEED, OP_SWAP, OP_YSHIFT, OP_CENTER = range(5)
PUSH_TAPS, PUSH_TRK, PUSH_ROT = 1, 2, 4
ROT_DELAY, TAPS_DELAY, TRK_DELAY = 1, 7, 14
DETECT_DELAY = 9
WORD_TRK = 256
WORD_ROT = 260
WORD_PUSH = 264
# row operation: (sets pushed, taps marked)
OP_PUSH = {
    OP_CLEAR: (PUSH_TAPS | PUSH_TRK | PUSH_ROT, 0),
    OP_RESEED: (PUSH_TAPS | PUSH_TRK, 1),
    OP_SWAP: (PUSH_TAPS | PUSH_TRK, 1),
    OP_YSHIFT: (PUSH_TAPS, 1),
    OP_CENTER: (PUSH_TAPS, 0),
}

# reset values and fields of the committed and configured words
RST_MU = 0x6686
RST_FORMAT = 0
RST_ADAPT_CTRL = 0x100F0020
RST_ADAPT_THR = 0x019A0400
# CMA error power of noiseless 16QAM at its radius, 1.0 = 4096, added to THR for that error
CMA_FLOOR_16QAM = 891
ADAPT_BLOCK, ADAPT_LEAK = 8, 12
ADAPT_FIR_EN, ADAPT_TRK_EN, ADAPT_ROT_EN, ADAPT_CENTER_EN = 16, 17, 18, 19
ADAPT_CONV_BLOCKS = 24
MU_FIELD_TRK = 12


def neg(value):
    return fxp.sat(-fxp.i64(value), fxp.TAP_W)


def acc_neg(value):
    return fxp.sat(-fxp.i64(value), ACC_W)


def clip16(value):
    return fxp.sat(value, 16)


class AdaptModel(UnitModel):
    NAME = "adapt"
    INPUTS = (
        "mi_valid", "mi_tag", "cm_pend_taps", "cfg_ctrl", "cfg_adapt_ctrl",
        "seq_clear", "seq_reseed", "sy_swap_req", "sy_yshift_req",
        "ad_win_req", "ad_win_we", "ad_win_addr", "ad_win_wdata",
        "mi_reg_valid", "mi_reg_xi", "mi_reg_xq", "mi_reg_yi", "mi_reg_yq", "fo_valid", "fo_phase",
        "cp_pre_valid", "cp_pre_xi", "cp_pre_xq", "cp_pre_yi", "cp_pre_yq", "cp_pre_phase_x", "cp_pre_phase_y",
        "cp_pre_tag", "seq_state", "cfg_adapt_thr", "cm_pend_mu", "cm_pend_format",
        "mi_xi", "mi_xq", "mi_yi", "mi_yq", "sy_yshift",
    )
    OUTPUTS = {
        "taps": ("ad_taps_load", ("ad_taps_re", "ad_taps_im", "ad_taps_mark", "ad_reseed_done")),
        "trk": ("ad_trk_load", ("ad_trk_re", "ad_trk_im")),
        "rot": ("ad_rot_load", ("ad_rot_re", "ad_rot_im")),
        "window": ("ad_win_ack", ("ad_win_rdata", "ad_win_err")),
        "singular": ("ad_singular", ()),
        "converged": ("~ad_converged", ("ad_converged",)),
        "err": ("~ad_err", ("ad_err",)),
        "status": ("~ad_status", ("ad_status",)),
        "centroid": ("~ad_centroid", ("ad_centroid",)),
    }
    # clocks of history kept for the reads that look back (G, Q, centroid, detector)
    HISTORY = 16

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.centre = (ntaps - 1) // 2
        self.lanes = min(p, 16)
        self.lanes_log2 = self.lanes.bit_length() - 1
        self.step_log2 = step_log2(self.lanes_log2)
        self.matrix_shift = self.step_log2 - self.lanes_log2
        # the rotation rate path exists above P = 8 only
        self.has_rate = p > SMALL_P_MAX
        self.reset()

    def reset(self):
        self.time = 0
        self.taps_re, self.taps_im = self.reset_taps()
        self.trk_re, self.trk_im = self.identity()
        self.rot_re, self.rot_im = self.identity()
        self.rate = np.zeros(3, dtype=np.int64)
        self.pending = {}
        self.new_requests = {}
        self.loads = {}
        self.busy_until = -1
        self.push_from = 0
        self.last_op = -1 << 20
        self.ack_clock = None
        self.yshift = 0
        self.cshift = 0
        self.state = SEQ_IDLE
        self.blind_commit = CommitStage({"taps": self.ntaps, "mu": RST_MU, "format": RST_FORMAT})
        self.decision_commit = CommitStage({"mu": RST_MU, "format": RST_FORMAT})
        # the detector output register leaves reset at zero, then shows the reset taps
        self.detect = deque([(0, 0)] * (DETECT_DELAY - 1), maxlen=DETECT_DELAY)
        self.level = 0
        self.level_inputs = (0, 0, 0)
        self.converged = None
        self.converged_q = 0
        self.status = None
        self.err_value = None
        self.centroid_value = None
        self._derived = None

        # loop pipelines, keyed by the clock of their next step
        self.pipe = {}
        self.history = deque(maxlen=self.HISTORY)
        self.regressors = {}
        self.reg_count = 0
        self.beat_count = 0
        self.decision_count = 0
        self.nco = deque()
        self.last_entry_mode = MODE_NONE

        # FIR block and convergence
        self.block_re = np.zeros((4, self.ntaps), dtype=np.int64)
        self.block_im = np.zeros((4, self.ntaps), dtype=np.int64)
        self.block_count = 0
        self.block_power_sum = 0
        self.power = 0
        self.count = 0
        self.mode = MODE_NONE

        # the working set of the clocks before reset, for reads that look back past it
        identity = self.identity()
        taps_re, taps_im = self.reset16()
        self.reset_entry = {"trk": form_elements(*identity), "g": detector_response(taps_re, taps_im, self.ntaps),
                            "centroid": centroid(taps_re, taps_im), "trk_view": views(*identity),
                            "rot_view": views(*identity), "rate": np.zeros(3, dtype=np.int64)}

    # working set, held as 24-bit accumulators

    def reset_taps(self, count=None):
        """Start taps on hxx and hyy as accumulators: those of NTAPS after reset, of the active count on a restart."""
        re = np.zeros((4, self.ntaps), dtype=np.int64)
        start = start_taps(self.p, self.ntaps, restart_row(self.ntaps, count)) << ACC_SHIFT
        re[0] = start
        re[3] = start
        return re, np.zeros((4, self.ntaps), dtype=np.int64)

    @staticmethod
    def identity():
        """Reset matrix held as (a, b): a = 1.0, b = 0."""
        return np.array([fxp.TAP_ONE << ACC_SHIFT, 0], dtype=np.int64), np.zeros(2, dtype=np.int64)

    def reset16(self):
        re, im = self.reset_taps()
        return acc_value(re), acc_value(im)

    def taps16(self):
        return acc_value(self.taps_re), acc_value(self.taps_im)

    def idle(self, t):
        return not self.pending and t > self.busy_until

    def in_flight(self, t):
        return self.push_from <= t <= self.busy_until

    def suspended(self, t):
        return bool(self.pending) or self.in_flight(t)

    def schedule(self, clock, kind, value):
        self.pipe.setdefault(clock, []).append((kind, value))

    def load(self, clock, kind, mark=0, reseed=0):
        entry = self.loads.setdefault(clock, {})
        old_mark, old_reseed = entry.get(kind, (0, 0))
        entry[kind] = (old_mark | mark, old_reseed | reseed)

    def start_push(self, t, sets, mark, reseed=False):
        last = t
        for bit, kind, delay in ((PUSH_ROT, "rot", ROT_DELAY), (PUSH_TAPS, "taps", TAPS_DELAY),
                                 (PUSH_TRK, "trk", TRK_DELAY)):
            if sets & bit:
                self.load(t + delay, kind, mark if kind == "taps" else 0, int(reseed) if kind == "taps" else 0)
                last = max(last, t + delay)
        if t >= self.busy_until:
            self.push_from = t + 1
        self.busy_until = max(self.busy_until, last)

    def row_operation(self, op, value, count):
        re, im = self.taps_re, self.taps_im
        if op == OP_CLEAR:
            self.taps_re, self.taps_im = self.reset_taps(count)
            self.trk_re, self.trk_im = self.identity()
            self.rot_re, self.rot_im = self.identity()
            self.rate = np.zeros(3, dtype=np.int64)
        elif op == OP_RESEED:
            self.taps_re, self.taps_im = reseed_acc(re, im)
        elif op == OP_SWAP:
            order = [2, 3, 0, 1]
            self.taps_re, self.taps_im = re[order].copy(), im[order].copy()
            # a = conj(a), b = -conj(b)
            self.trk_re = np.array([self.trk_re[0], acc_neg(self.trk_re[1])], dtype=np.int64)
            self.trk_im = np.array([acc_neg(self.trk_im[0]), self.trk_im[1]], dtype=np.int64)
        elif op == OP_YSHIFT:
            self.taps_re, self.taps_im = shift_rows(re, im, (2, 3), value)
            self.yshift = max(-8, min(7, self.yshift + value))
        elif op == OP_CENTER:
            self.taps_re, self.taps_im = shift_rows(re, im, range(4), value)
            self.cshift = max(-8, min(7, self.cshift + value))

    def window(self, rec, t, owner):
        if not rec.get("ad_win_req") or t == self.ack_clock or not self.idle(t):
            return False
        self.ack_clock = t + 1
        index = rec["ad_win_addr"]
        write = rec["ad_win_we"]
        word = rec["ad_win_wdata"]
        f, n = index // 32, index % 32
        if index < 128:
            valid = n < self.ntaps
        else:
            valid = WORD_TRK <= index <= WORD_PUSH
        err = not valid or (write and owner)
        rdata = 0
        if not err and write:
            re, im = fxp.sfield(word, 0, 16) << ACC_SHIFT, fxp.sfield(word, 16, 16) << ACC_SHIFT
            if index < 128:
                self.taps_re, self.taps_im = self.taps_re.copy(), self.taps_im.copy()
                self.taps_re[f, n], self.taps_im[f, n] = re, im
            elif index < WORD_ROT:
                self.trk_re, self.trk_im = matrix_word_write(self.trk_re, self.trk_im, index - WORD_TRK, re, im)
            elif index < WORD_PUSH:
                self.rot_re, self.rot_im = matrix_word_write(self.rot_re, self.rot_im, index - WORD_ROT, re, im)
            elif word & 7:
                self.start_push(t, word & 7, 0)
        elif not err:
            if index < 128:
                re, im = self.taps_re[f, n], self.taps_im[f, n]
            elif index < WORD_ROT:
                re, im = (int(part[index - WORD_TRK]) << ACC_SHIFT for part in self.trk16())
            elif index < WORD_PUSH:
                re, im = (int(part[index - WORD_ROT]) << ACC_SHIFT for part in self.rot16())
            else:
                re, im = 0, 0
            re, im = int(re) >> ACC_SHIFT, int(im) >> ACC_SHIFT
            rdata = (re & 0xFFFF) | ((im & 0xFFFF) << 16)
        self.emit("window", {"clock": t + 1, "rdata": rdata, "err": int(err)})
        return True

    def derived(self, count=None):
        """Detector response, 16-bit taps and centroid of the working set, kept until the taps or count change."""
        key = (self.taps_re, self.taps_im, self.blind_commit["taps"] if count is None else count)
        cached = self._derived
        if cached is None or cached[0][0] is not key[0] or cached[0][1] is not key[1] or cached[0][2] != key[2]:
            taps_re, taps_im = self.taps16()
            cached = (key, detector_response(taps_re, taps_im, key[2]), centroid(taps_re, taps_im))
            self._derived = cached
        return cached[1], cached[2]

    def detector(self, count=None):
        (g_re, g_im), _ = self.derived(count)
        dv_re = g_re[0] * g_re[3] - g_im[0] * g_im[3] - (g_re[1] * g_re[2] - g_im[1] * g_im[2])
        dv_im = g_re[0] * g_im[3] + g_im[0] * g_re[3] - (g_re[1] * g_im[2] + g_im[1] * g_re[2])
        d_re, d_im = clip16(dv_re >> 16), clip16(dv_im >> 16)
        return int(max(abs(d_re), abs(d_im)))

    # inputs of one clock

    def lanes_of(self, rec, prefix):
        count = self.lanes
        parts = [fxp.unpack(rec.get(f"{prefix}_{bus}", 0), self.p, fxp.SW)[:count] for bus in ("xi", "xq", "yi", "yq")]
        return (parts[0], parts[1]), (parts[2], parts[3])

    def store_regressors(self, rec):
        parts = [fxp.unpack(rec.get(f"mi_reg_{bus}", 0), self.lanes * self.ntaps, fxp.SW).reshape(self.lanes, self.ntaps)
                 for bus in ("xi", "xq", "yi", "yq")]
        self.regressors[self.reg_count] = parts
        self.regressors.pop(self.reg_count - 128, None)
        self.reg_count += 1

    def rebuilt(self, number):
        """Regressors of one beat rebuilt from one sample line per part, as the history stores them."""
        parts = self.regressors.get(number)
        if parts is None:
            zero = np.zeros((self.lanes, self.ntaps), dtype=np.int64)
            return [zero] * 4, [zero] * 4
        c2 = 2 * self.centre
        index = 2 * np.arange(self.lanes)[:, None] + c2 - np.arange(self.ntaps)[None, :]
        lines = []
        for part in parts:
            line = np.zeros(c2 + 1 + 2 * (self.lanes - 1), dtype=np.int64)
            line[: c2 + 1] = part[0, ::-1]
            for k in range(1, self.lanes):
                line[c2 + 2 * k] = part[k, 0]
                line[c2 + 2 * k - 1] = part[k, 1]
            lines.append(line[index])
        return lines, parts

    def blind_beat(self, rec, t):
        """Errors of a valid mimo output beat, and the steps of the tracker and rotation loops."""
        token = rec.get("mi_tag", 0) & 1
        fields = self.blind_commit.beat(token, {"taps": rec.get("cm_pend_taps", self.ntaps),
                                                "mu": rec.get("cm_pend_mu", RST_MU),
                                                "format": rec.get("cm_pend_format", RST_FORMAT)})
        fmt, mu = fields["format"], fields["mu"]
        x, y = self.lanes_of(rec, "mi")
        number = self.beat_count
        self.beat_count += 1
        state = self.state

        # blind error of the FIR, which enters if S names a blind error five clocks later
        kind = MODE_RDE if state >= SEQ_FOE and fmt == QAM16 else MODE_CMA
        fir_x, fir_y = blind_error(*x, kind, fmt), blind_error(*y, kind, fmt)
        shift = fxp.field(mu, MU_FIELD[kind], 4)
        floor = CMA_FLOOR_16QAM if kind == MODE_CMA and fmt == QAM16 else 0
        self.schedule(t + 5, "blind", (kind, fir_x[:2], fir_y[:2], shift, number, floor))
        if state < SEQ_CMA:
            return

        # CMA errors of the tracker and rotation loops
        if kind == MODE_CMA:
            cx, cy = fir_x, fir_y
        else:
            cx, cy = blind_error(*x, MODE_CMA, fmt), blind_error(*y, MODE_CMA, fmt)
        mu_trk = fxp.field(mu, MU_FIELD_TRK, 4)
        self.schedule(t + 6, "trk_read", (x, y, mu_trk))
        self.schedule(t + 12, "rot_read", (cx[:2], cy[:2], number, mu_trk, t))

    def decision_beat(self, rec, t):
        token = rec.get("cp_pre_tag", 0) & 1
        fields = self.decision_commit.beat(token, {"mu": rec.get("cm_pend_mu", RST_MU),
                                                   "format": rec.get("cm_pend_format", RST_FORMAT)})
        fmt = fields["format"]
        number = self.decision_count
        self.decision_count += 1
        nco = self.nco.popleft() if self.nco else np.zeros(self.lanes, dtype=np.int64)
        tag = Tag.decode(rec.get("cp_pre_tag", 0), self.p)
        # decide every training lane, because a training is judged only after it has left this stage,
        # and above P = 8 a pilot before DD, because zm_cpr can still sit a quarter or half turn off
        known = np.zeros(self.lanes, dtype=bool)
        known[0] = tag.plt and not tag.trn and takes_reference(self.state, self.p)
        errors = []
        for pol, (part, refs) in enumerate(zip(self.lanes_of(rec, "cp_pre"), (tag.ref_x, tag.ref_y))):
            ref_i = np.array([(refs >> (2 * k)) & 1 for k in range(self.lanes)])
            ref_q = np.array([(refs >> (2 * k + 1)) & 1 for k in range(self.lanes)])
            phase = fxp.unpack(rec.get(f"cp_pre_phase_{'xy'[pol]}", 0), self.p, fxp.PHASE_W, signed=False)[: self.lanes]
            errors.append(dd_error(*part, fmt, known, ref_i, ref_q, nco + phase)[:2])
        shift = fxp.field(fields["mu"], MU_FIELD[MODE_DD], 4)
        self.schedule(t + 6, "decision", (MODE_DD, errors[0], errors[1], shift, number, 0))

    # loop steps of one clock

    def enter(self, t, entry):
        """An error enters the back-rotation: gradient and error power of the beat."""
        kind, ex, ey, shift, number, floor = entry
        ex, ey = error_at_fir(ex, ey, *self.trk16())
        changed = kind != self.last_entry_mode
        self.last_entry_mode = kind
        lines, _ = self.rebuilt(number)
        g_re, g_im = fir_gradient(ex, ey, (lines[0], lines[1]), (lines[2], lines[3]))
        self.schedule(t + 7, "block", (kind, g_re, g_im, error_power(ex, ey), shift, changed, floor))

    def trk16(self):
        """Tracker elements m00, m01, m10, m11 built from the views of a and b."""
        return form_elements(self.trk_re, self.trk_im)

    def rot16(self):
        return form_elements(self.rot_re, self.rot_im)

    def past(self, clock, now):
        """History entry of an earlier clock; before reset, the working set of reset."""
        back = now - clock
        if back < len(self.history):
            return self.history[-1 - back]
        return self.reset_entry

    def block_step(self, t, rec, beat, clear):
        """Block sum update at the end of clock t; a block end writes the accumulators in t + 1."""
        if clear:
            self.block_re[:] = 0
            self.block_im[:] = 0
            self.block_count = 0
            self.block_power_sum = 0
            self.count = 0
            return
        if beat is None:
            return
        kind, g_re, g_im, power, shift, changed, floor = beat
        if changed:
            self.block_re[:] = 0
            self.block_im[:] = 0
            self.block_count = 0
            self.block_power_sum = 0
        self.block_re += g_re
        self.block_im += g_im
        self.block_power_sum += power
        self.block_count += 1
        block_log2 = min(fxp.field(rec.get("cfg_adapt_ctrl", RST_ADAPT_CTRL), ADAPT_BLOCK, 3), 4)
        if self.block_count < (1 << block_log2):
            return
        self.power = block_power(self.block_power_sum, self.lanes_log2, block_log2)
        thr = rec.get("cfg_adapt_thr", RST_ADAPT_THR)
        threshold = fxp.field(thr, 16, 16) if kind == MODE_DD else fxp.field(thr, 0, 16) + floor
        self.count = convergence_count(self.count, self.power, threshold, kind, self.mode)
        self.mode = kind
        boost = rde_boost(self.p, kind)
        self.schedule(t + 1, "fir_write", (self.block_re.copy(), self.block_im.copy(), shift, block_log2, boost))
        self.block_re[:] = 0
        self.block_im[:] = 0
        self.block_count = 0
        self.block_power_sum = 0

    def err_word(self):
        return (self.power & 0xFFFF) | (self.count << 16) | (self.mode << 24) | ((self.cshift & 15) << 28)

    def clock(self, rec):
        t = self.time
        owner = fxp.field(rec["cfg_ctrl"], 1, 1)
        adapt_ctrl = rec.get("cfg_adapt_ctrl", RST_ADAPT_CTRL)
        state = self.state

        # load strobes of this clock show the working set
        for kind, (mark, reseed) in sorted(self.loads.pop(t, {}).items()):
            if kind == "taps":
                taps_re, taps_im = self.taps16()
                self.emit("taps", {"clock": t, "taps_re": taps_re.reshape(-1), "taps_im": taps_im.reshape(-1),
                                   "mark": mark, "reseed": reseed})
            elif kind == "trk":
                trk_re, trk_im = self.trk16()
                self.emit("trk", {"clock": t, "trk_re": trk_re, "trk_im": trk_im})
            else:
                rot_re, rot_im = self.rot16()
                self.emit("rot", {"clock": t, "rot_re": rot_re, "rot_im": rot_im})

        # registered outputs of this clock
        err = self.err_word()
        if err != self.err_value:
            self.err_value = err
            self.emit("err", {"clock": t, "err": err})

        count_seen, mode_seen = self.count, self.mode

        # requests of the clock before are pending now
        self.pending.update(self.new_requests)
        self.new_requests = {}
        suspended = self.suspended(t)
        yshift = self.yshift

        # The active tap count of this clock switches with a token on this clock's mimo beat.
        count = self.blind_commit["taps"]
        if rec.get("mi_valid") and rec.get("mi_tag", 0) & 1:
            count = rec.get("cm_pend_taps", self.ntaps)

        # reads of the working set in this clock
        response, moment_energy = self.derived(count)
        self.detect.append((owner, self.detector(count)))
        self.history.append({"trk": self.trk16(), "g": response, "centroid": moment_energy,
                             "trk_view": views(self.trk_re, self.trk_im), "rot_view": views(self.rot_re, self.rot_im),
                             "rate": self.rate})
        # the centroid pipeline shows zero until its valid flag arrives
        moment, energy = self.history[-8]["centroid"] if len(self.history) >= 8 else (0, 0)
        centroid_word = centroid_register(moment, energy)
        if centroid_word != self.centroid_value:
            self.centroid_value = centroid_word
            self.emit("centroid", {"clock": t, "centroid": centroid_word})
        steps = self.pipe.pop(t, [])
        writes = {}
        block_beat = None
        source = fir_source(state, self.p)
        for kind, value in steps:
            if kind == source:
                self.enter(t, value)
            elif kind == "block":
                block_beat = value
            elif kind == "fir_write":
                writes["fir"] = value
            elif kind == "trk_read":
                x, y, mu_trk = value
                q = tracker_q(x, y, self.lanes_log2)
                step = tracker_step(q, *views(self.trk_re, self.trk_im))
                self.schedule(t + 2, "trk_write", (step, mu_trk))
            elif kind == "trk_write":
                writes["trk"] = value
            elif kind == "rot_read":
                # Q from the M and G of clock t + 6, G from the taps of t + 2, c16 and d16 of t + 12
                ex, ey, number, mu_trk, beat_clock = value
                q_re, q_im = rotation_q(*self.past(beat_clock + 6, t)["trk"], *self.past(beat_clock + 2, t)["g"])
                _, parts = self.rebuilt(number)
                ux = (parts[0][:, self.centre], parts[1][:, self.centre])
                uy = (parts[2][:, self.centre], parts[3][:, self.centre])
                # rate terms from the sums ten clocks after the beat
                rate = rate_terms(self.past(beat_clock + 10, t)["rate"]) if self.has_rate else RATE_ZERO
                gradient, terms = rotation_gradient(ex, ey, ux, uy, q_re, q_im, self.lanes_log2, rate)
                step = rotation_apply(terms, *views(self.rot_re, self.rot_im))
                self.schedule(t + 3, "rot_write", (step, mu_trk, gradient))
            elif kind == "rot_write":
                writes["rot"] = value

        # window access first, then a pending row operation
        seen = self.window(rec, t, owner)
        operation = False
        if not seen and self.pending and t > self.busy_until:
            op = min(self.pending)
            value = self.pending.pop(op)
            self.row_operation(op, value, count)
            sets, mark = OP_PUSH[op]
            self.start_push(t, sets, mark, op == OP_RESEED)
            self.last_op = t
            operation = True

        # FIR block sum and loop writes at the end of this clock
        clear = suspended or bool(rec.get("seq_clear")) or not owner
        self.block_step(t, rec, block_beat, clear)
        allowed = owner and not suspended and not operation
        if "fir" in writes and allowed and fxp.field(adapt_ctrl, ADAPT_FIR_EN, 1):
            sum_re, sum_im, shift, block_log2, boost = writes["fir"]
            active = active_taps(self.ntaps, count)
            leak = fxp.field(adapt_ctrl, ADAPT_LEAK, 4)
            self.taps_re, self.taps_im = fir_write(self.taps_re, self.taps_im, sum_re, sum_im, shift,
                                                   self.step_log2, block_log2, leak, active, boost)
            self.load(t + 1, "taps")
        if "trk" in writes and allowed and fxp.field(adapt_ctrl, ADAPT_TRK_EN, 1):
            (step_re, step_im), mu_trk = writes["trk"]
            correction = renormalization(*self.past(t - 5, t)["trk_view"])
            shift = mu_trk + 6 + self.matrix_shift
            self.trk_re, self.trk_im = matrix_write(self.trk_re, self.trk_im, step_re, step_im, shift, correction)
            self.load(t + 1, "trk")
        rot_enable = fxp.field(adapt_ctrl, ADAPT_ROT_EN, 1)
        if "rot" in writes and allowed and rot_enable:
            (step_re, step_im), mu_trk, gradient = writes["rot"]
            correction = renormalization(*self.past(t - 5, t)["rot_view"])
            shift = mu_trk + 7 + self.matrix_shift
            self.rot_re, self.rot_im = matrix_write(self.rot_re, self.rot_im, step_re, step_im, shift, correction)
            self.load(t + 1, "rot")
            if self.has_rate:
                self.rate = rate_sum(self.rate, gradient, rate_weight(state, fxp.field(adapt_ctrl, ADAPT_TRK_EN, 1)))
        # clearing wins over a write of the same clock
        if not owner or not rot_enable:
            self.rate = np.zeros(3, dtype=np.int64)

        # requests of this clock become pending from the next one
        if rec.get("seq_clear"):
            if owner:
                self.new_requests[OP_CLEAR] = 0
            for op in (OP_RESEED, OP_SWAP, OP_YSHIFT, OP_CENTER):
                self.pending.pop(op, None)
            self.yshift = 0
            self.cshift = 0
        if rec.get("seq_reseed"):
            self.new_requests[OP_RESEED] = 0
        if rec.get("sy_swap_req"):
            self.new_requests[OP_SWAP] = 0
        if rec.get("sy_yshift_req"):
            self.new_requests[OP_YSHIFT] = fxp.sfield(rec.get("sy_yshift", 0), 0, 3)

        # centering shift during CMA
        if (state == SEQ_CMA and owner and fxp.field(adapt_ctrl, ADAPT_CENTER_EN, 1) and not rec.get("ad_win_req")
                and not self.pending and t > self.busy_until and t - self.last_op > 16
                and len(self.history) > 8):
            shift = centering_request(*self.history[-9]["centroid"])
            if shift:
                self.new_requests[OP_CENTER] = shift

        # beats of this clock
        if rec.get("mi_reg_valid"):
            self.store_regressors(rec)
        if rec.get("fo_valid"):
            self.nco.append(fxp.unpack(rec.get("fo_phase", 0), self.lanes, fxp.PHASE_W, signed=False))
        if rec.get("mi_valid"):
            self.blind_beat(rec, t)
        if rec.get("cp_pre_valid"):
            self.decision_beat(rec, t)

        # singularity level, a register on the mag, CTRL.ADAPT_EN and threshold of the clock before
        magnitude = self.detect[0][1]
        owner_before, threshold, magnitude_before = self.level_inputs
        self.level_inputs = (owner, fxp.field(adapt_ctrl, 0, 8), magnitude)
        level = int(bool(owner_before and threshold and magnitude_before < threshold and t >= DETECT_DELAY + 1))
        if level and not self.level:
            self.emit("singular", {})
        self.level = level
        status = (owner_before | (level << 1) | (int(suspended) << 2)
                  | ((yshift & 15) << 4) | (magnitude << 16))
        if status != self.status:
            self.status = status
            self.emit("status", {"clock": t, "status": status})

        # ad_converged is a register that leaves reset low
        converged = self.converged_q
        block_log2 = min(fxp.field(adapt_ctrl, ADAPT_BLOCK, 3), 4)
        self.converged_q = int(not owner or (count_seen >= fxp.field(adapt_ctrl, ADAPT_CONV_BLOCKS, 8)
                                             and SEQ_CMA <= state <= SEQ_LOCKED
                                             and count_seen >= decision_blocks(self.p, mode_seen, block_log2)))
        if converged != self.converged:
            self.converged = converged
            self.emit("converged", {"clock": t, "converged": converged})
        self.state = rec.get("seq_state", SEQ_IDLE)
        self.time += 1

    def observe(self, stream, rec):
        t = rec["_clock"]
        n = 4 * self.ntaps
        if stream == "taps":
            return {"clock": t, "taps_re": fxp.unpack(rec["ad_taps_re"], n, fxp.TAP_W),
                    "taps_im": fxp.unpack(rec["ad_taps_im"], n, fxp.TAP_W),
                    "mark": rec["ad_taps_mark"], "reseed": rec["ad_reseed_done"]}
        if stream == "trk":
            return {"clock": t, "trk_re": fxp.unpack(rec["ad_trk_re"], 4, fxp.TAP_W),
                    "trk_im": fxp.unpack(rec["ad_trk_im"], 4, fxp.TAP_W)}
        if stream == "rot":
            return {"clock": t, "rot_re": fxp.unpack(rec["ad_rot_re"], 4, fxp.TAP_W),
                    "rot_im": fxp.unpack(rec["ad_rot_im"], 4, fxp.TAP_W)}
        if stream == "window":
            return {"clock": t, "rdata": rec["ad_win_rdata"], "err": rec["ad_win_err"]}
        if stream == "converged":
            return {"clock": t, "converged": rec["ad_converged"]}
        if stream in ("err", "status", "centroid"):
            return {"clock": t, stream: rec[f"ad_{stream}"]}
        return {}


# adaptation arithmetic

ACC_W = 24
ACC_SHIFT = 8
MODE_NONE, MODE_CMA, MODE_RDE, MODE_DD = range(4)
MU_FIELD = {MODE_CMA: 0, MODE_RDE: 4, MODE_DD: 8}
QPSK, QAM16 = 0, 1
CMA_RADIUS = {QPSK: 1048576, QAM16: 1384120}
RDE_EDGES = (629146, 1468006)
RDE_RADII = (209715, 1048576, 1887437)
REF_LEVEL = {QPSK: 724, QAM16: 972}
QAM_INNER = 324
QAM_EDGE = 648
SEQ_IDLE, SEQ_WAIT, SEQ_CMA, SEQ_FRAME, SEQ_FOE, SEQ_CPR, SEQ_RDE, SEQ_DD, SEQ_LOCKED = range(9)
# states of the cp_pre beat in which lane 0 of a pilot beat takes its reference above P = 8
REFERENCE_STATES = (SEQ_DD, SEQ_LOCKED)
# beats of decisions that hold ad_converged low above P = 8
DECISION_SETTLE_BEATS = 128


def rnd(value, shift):
    """rnd_s: floor(v / 2^s) plus bit s - 1 of v, v itself for s = 0."""
    return fxp.round_shift(value, shift)


def conj_im(im):
    """Imaginary part of a conjugate, negation saturating at 16 bits."""
    return neg(im)


def acc_value(acc):
    """16-bit coefficient seen by mimo, the window and the detector."""
    return fxp.i64(acc) >> ACC_SHIFT


# the tracker and rotation loops take the CMA error in every mode
LOOP_MODE = MODE_CMA

# builds up to this P keep the unit start tap and have no rotation rate path
SMALL_P_MAX = 8
RATE_SHIFT = 6
# each part of a rate sum stays where its rate term reaches the 16-bit range of gp
RATE_MAX = (1 << RATE_SHIFT) * 32767
RATE_ZERO = (0, 0, 0)
START_CUTOFF = 0.6
START_REACH = 7


def fir_source(state, p):
    """Error that enters the FIR in a registered sequencer state: "blind", "decision" or None.

    Above P = 8 the decision error takes over from CPR on, up to P = 8 from DD on.
    """
    if state in (SEQ_DD, SEQ_LOCKED) or (p > SMALL_P_MAX and state in (SEQ_CPR, SEQ_RDE)):
        return "decision"
    if state in (SEQ_CMA, SEQ_FRAME, SEQ_FOE, SEQ_CPR, SEQ_RDE):
        return "blind"
    return None


def takes_reference(state, p):
    """Whether lane 0 of a pilot beat seen on cp_pre while S is state takes its reference: always up to P = 8."""
    return p <= SMALL_P_MAX or state in REFERENCE_STATES


def decision_blocks(p, mode, block_log2):
    """Least COUNT for ad_converged under ADAPT_ERR.MODE: 128 / 2^b for the decision error above P = 8, else 0."""
    if p > SMALL_P_MAX and mode == MODE_DD:
        return DECISION_SETTLE_BEATS >> block_log2
    return 0


def modes(state, fmt, p):
    """FIR error and the FIR's blind error of a registered sequencer state."""
    source = fir_source(state, p)
    if source is None:
        return MODE_NONE, MODE_NONE
    blind = MODE_CMA if state in (SEQ_CMA, SEQ_FRAME) or fmt == QPSK else MODE_RDE
    fir = MODE_DD if source == "decision" else blind
    return fir, blind


def blind_error(yi, yq, mode, fmt):
    """CMA or RDE error of mimo output symbols: (ei, eq, dq)."""
    yi, yq = fxp.i64(yi), fxp.i64(yq)
    pw = yi * yi + yq * yq
    if mode == MODE_RDE:
        radius = np.where(pw < RDE_EDGES[0], RDE_RADII[0], np.where(pw < RDE_EDGES[1], RDE_RADII[1], RDE_RADII[2]))
    else:
        radius = CMA_RADIUS[fmt]
    dq = fxp.sat((radius - pw) >> 6, 16)
    return fxp.sat(rnd(yi * dq, 14), 12), fxp.sat(rnd(yq * dq, 14), 12), dq


def decide(value, fmt):
    """Per-dimension decision of a symbol component."""
    value = fxp.i64(value)
    if fmt == QPSK:
        return np.where(value >= 0, REF_LEVEL[QPSK], -REF_LEVEL[QPSK])
    outer = REF_LEVEL[QAM16]
    return np.where(value >= QAM_EDGE, outer, np.where(value >= 0, QAM_INNER,
                                                       np.where(value >= -QAM_EDGE, -QAM_INNER, -outer)))


def dd_error(zi, zq, fmt, known, ref_i, ref_q, theta):
    """Decision-directed error rotated back into the mimo output domain: (emi, emq, eci, ecq).

    known marks lanes whose target is the reference symbol, whose sign bits
    are ref_i and ref_q (1 negative). theta is the total phase in 1/1024 turn.
    """
    zi, zq = fxp.i64(zi), fxp.i64(zq)
    level = REF_LEVEL[fmt]
    di = np.where(known, np.where(fxp.i64(ref_i) == 1, -level, level), decide(zi, fmt))
    dq = np.where(known, np.where(fxp.i64(ref_q) == 1, -level, level), decide(zq, fmt))
    eci, ecq = fxp.sat(di - zi, 12), fxp.sat(dq - zq, 12)
    cos, sin = fxp.sincos(fxp.uwrap(theta, fxp.PHASE_W))
    emi, emq = fxp.cmul(eci, ecq, cos, sin, shift=11, out_w=12)
    return emi, emq, eci, ecq


def error_at_fir(ex, ey, m_re, m_im):
    """Error of both polarizations carried back through the tracker (M^H e).

    ex and ey are (re, im) pairs of lane arrays; m_re and m_im hold m00, m01,
    m10 and m11.
    """
    def term(m, e):
        re, im = fxp.i64(m_re[m]), conj_im(fxp.i64(m_im[m]))
        return re * e[0] - im * e[1], re * e[1] + im * e[0]

    x0, x1 = term(0, ex), term(2, ey)
    y0, y1 = term(1, ex), term(3, ey)
    return ((fxp.sat(rnd(x0[0] + x1[0], 14), 12), fxp.sat(rnd(x0[1] + x1[1], 14), 12)),
            (fxp.sat(rnd(y0[0] + y1[0], 14), 12), fxp.sat(rnd(y0[1] + y1[1], 14), 12)))


def fir_gradient(ex, ey, reg_x, reg_y):
    """Beat gradient g[f][n] summed over lanes: (re, im), each 4 x NTAPS.

    ex and ey are (re, im) lane arrays of the error at the FIR output;
    reg_x and reg_y are (re, im) arrays of lanes x NTAPS.
    """
    pairs = ((ex, reg_x), (ex, reg_y), (ey, reg_x), (ey, reg_y))
    re, im = [], []
    for error, reg in pairs:
        er, ei = fxp.i64(error[0])[:, None], fxp.i64(error[1])[:, None]
        rr, ri = fxp.i64(reg[0]), fxp.i64(reg[1])
        re.append(np.sum(er * rr + ei * ri, axis=0))
        im.append(np.sum(ei * rr - er * ri, axis=0))
    return np.array(re), np.array(im)


def active_taps(ntaps, count):
    centre = (ntaps - 1) // 2
    return np.abs(np.arange(ntaps) - centre) <= count // 2


def step_log2(lanes_log2):
    """Lanes of the step normalization, never fewer than eight, so that every P takes the steps per symbol of P = 8."""
    return max(lanes_log2, 3)


def rde_boost(p, mode):
    """r of the FIR step shift: 1 for a block of the RDE mode above P = 8, which doubles its step."""
    return int(p > SMALL_P_MAX and mode == MODE_RDE)


def fir_write(acc_re, acc_im, sum_re, sum_im, mu, lanes_log2, block_log2, leak, active, boost=0):
    """Accumulators after a block end: leakage, rounded block sum, inactive taps cleared."""
    shift = mu + lanes_log2 + block_log2 - 2 - boost

    def one(acc, total):
        acc = fxp.i64(acc)
        drain = acc >> leak if leak > 0 else 0
        return np.where(active[None, :], fxp.sat(acc - drain + rnd(total, shift), ACC_W), 0)

    return one(acc_re, sum_re), one(acc_im, sum_im)


def block_power(power_sum, lanes_log2, block_log2):
    """ADAPT_ERR.POWER of a block: mean error power per symbol, 1.0 = 4096."""
    return int(min(65535, int(power_sum) >> (1 + lanes_log2 + block_log2 + 8)))


def convergence_count(count, power, threshold, mode, previous_mode):
    """ADAPT_ERR.COUNT after a block end."""
    if power >= threshold:
        return 0
    if mode != previous_mode:
        return 1
    return min(255, count + 1)


def error_power(ex, ey):
    return int(sum(np.sum(fxp.i64(part) ** 2) for part in (*ex, *ey)))


def cmatmul(a_re, a_im, b_re, b_im):
    """Exact 2x2 complex product of matrices stored as [00, 01, 10, 11]."""
    a_re, a_im, b_re, b_im = (fxp.i64(v).reshape(2, 2) for v in (a_re, a_im, b_re, b_im))
    re = a_re @ b_re - a_im @ b_im
    im = a_re @ b_im + a_im @ b_re
    return re.reshape(4), im.reshape(4)


def rne(value, shift):
    """rne_s: v / 2^s rounded to the nearest integer, a tie to the even one."""
    value = fxp.i64(value)
    if shift <= 0:
        return value
    low = value >> shift
    rest = value - (low << shift)
    half = 1 << (shift - 1)
    return low + ((rest > half) | ((rest == half) & ((low & 1) == 1))).astype(np.int64)


def views(acc_re, acc_im):
    """16-bit views of the two values (a, b) or (c, d) of a matrix."""
    return acc_value(acc_re), acc_value(acc_im)


def form_elements(acc_re, acc_im):
    """Elements 00, 01, 10, 11 of [a b; -conj b conj a] built from the 16-bit views."""
    (a_re, b_re), (a_im, b_im) = views(acc_re, acc_im)
    return (np.array([a_re, b_re, neg(b_re), a_re], dtype=np.int64),
            np.array([a_im, b_im, b_im, neg(a_im)], dtype=np.int64))


def matrix_word_write(acc_re, acc_im, element, re, im):
    """A window write of one matrix element: the value that the element is built from takes it."""
    acc_re, acc_im = fxp.i64(acc_re).copy(), fxp.i64(acc_im).copy()
    if element == 0:
        acc_re[0], acc_im[0] = re, im
    elif element == 1:
        acc_re[1], acc_im[1] = re, im
    elif element == 2:
        acc_re[1], acc_im[1] = acc_neg(re), im
    else:
        acc_re[0], acc_im[0] = re, acc_neg(im)
    return acc_re, acc_im


def tracker_q(x, y, lanes_log2):
    """q = (|y|^2 - |x|^2) x conj(y) / 2 averaged over the lanes (re, im), 1.0 = 2^14."""
    xi, xq = fxp.i64(x[0]), fxp.i64(x[1])
    yi, yq = fxp.i64(y[0]), fxp.i64(y[1])
    dp = ((yi * yi + yq * yq) >> 9) - ((xi * xi + xq * xq) >> 9)
    w_re = rne(xi * yi + xq * yq, 9)
    w_im = rne(xq * yi - xi * yq, 9)
    shift = 9 + lanes_log2
    return fxp.sat(rne(np.sum(dp * w_re), shift), 16), fxp.sat(rne(np.sum(dp * w_im), shift), 16)


def tracker_step(q, view_re, view_im):
    """Tracker steps (Da, Db) before the rounding shift: Da = -(q conj b16), Db = q conj a16."""
    q_re, q_im = int(q[0]), int(q[1])
    a_re, b_re = int(view_re[0]), int(view_re[1])
    a_im, b_im = int(neg(view_im[0])), int(neg(view_im[1]))
    da_re, da_im = -(q_re * b_re - q_im * b_im), -(q_re * b_im + q_im * b_re)
    db_re, db_im = q_re * a_re - q_im * a_im, q_re * a_im + q_im * a_re
    return np.array([da_re, db_re], dtype=np.int64), np.array([da_im, db_im], dtype=np.int64)


def renormalization(view_re, view_im):
    """Corrections (Ca, Cb) of one matrix from its views: 1/16 of the first-order step back to unit norm."""
    view_re, view_im = fxp.i64(view_re), fxp.i64(view_im)
    norm = int(np.sum(view_re * view_re + view_im * view_im))
    eps = int(fxp.sat(rne((1 << 28) - norm, 12), 16))
    return rne(eps * view_re, 13), rne(eps * view_im, 13)


def matrix_write(acc_re, acc_im, step_re, step_im, shift, correction):
    """Matrix values after a loop write: rounded step plus the renormalization."""
    c_re, c_im = correction
    return (fxp.sat(fxp.i64(acc_re) + rne(step_re, shift) + c_re, ACC_W),
            fxp.sat(fxp.i64(acc_im) + rne(step_im, shift) + c_im, ACC_W))


def rotation_q(m_re, m_im, g_re, g_im):
    """Q, which approximates (M G)^H: Q[i][j] from N[j][i] of the exact N = M G."""
    n_re, n_im = cmatmul(m_re, m_im, g_re, g_im)
    order = [0, 2, 1, 3]
    return clip16(rne(n_re[order], 12)), clip16(-rne(n_im[order], 12))


def rotation_gradient(ex, ey, ux, uy, q_re, q_im, lanes_log2, rate=None):
    """Gradient (gp, gq) of a beat and the terms (p2, q2) of its step, each as (p, q re, q im).

    ex, ey are the blind errors before the tracker and ux, uy the centre-tap
    regressors, each a (re, im) pair of lane arrays. rate holds the rate
    terms (rp, rq re, rq im), which enter p2 and q2 before their rounding.
    """
    rate = RATE_ZERO if rate is None else rate
    s_re, s_im = [], []
    for e in (ex, ey):
        for u in (ux, uy):
            er, ei = fxp.i64(e[0]), fxp.i64(e[1])
            ur, ui = fxp.i64(u[0]), fxp.i64(u[1])
            s_re.append(fxp.sat(rne(np.sum(er * ur + ei * ui), 6 + lanes_log2), 16))
            s_im.append(fxp.sat(rne(np.sum(ei * ur - er * ui), 6 + lanes_log2), 16))
    k_re, k_im = cmatmul(q_re, q_im, s_re, s_im)
    sums = (int(k_im[0] - k_im[3]), int(k_re[1] - k_re[2]), int(k_im[1] + k_im[2]))
    gradient = tuple(int(clip16(rne(value, 14))) for value in sums)
    terms = tuple(int(clip16(rne(value + (int(r) << 14), 14))) for value, r in zip(sums, rate))
    return gradient, terms


def rotation_apply(terms, view_re, view_im):
    """Rotation steps (Dc, Dd) before the rounding shift: Dc = j p2 c16 - q2 conj(d16), Dd = j p2 d16 + q2 conj(c16)."""
    p2, q2_re, q2_im = terms
    c_re, d_re = int(view_re[0]), int(view_re[1])
    c_im, d_im = int(view_im[0]), int(view_im[1])
    cc_im, cd_im = int(neg(c_im)), int(neg(d_im))

    # Dc = j p2 c - q2 conj(d), Dd = j p2 d + q2 conj(c)
    dc_re = -p2 * c_im - (q2_re * d_re - q2_im * cd_im)
    dc_im = p2 * c_re - (q2_re * cd_im + q2_im * d_re)
    dd_re = -p2 * d_im + (q2_re * c_re - q2_im * cc_im)
    dd_im = p2 * d_re + (q2_re * cc_im + q2_im * c_re)
    return np.array([dc_re, dd_re], dtype=np.int64), np.array([dc_im, dd_im], dtype=np.int64)


def rotation_step(ex, ey, ux, uy, q_re, q_im, view_re, view_im, lanes_log2, rate=None):
    """Rotation steps (Dc, Dd) before the rounding shift, from K = Q S taken onto the form."""
    _, terms = rotation_gradient(ex, ey, ux, uy, q_re, q_im, lanes_log2, rate)
    return rotation_apply(terms, view_re, view_im)


def rate_terms(sums):
    """Rate terms (rp, rq re, rq im) of the rate sums (Vp, Vq re, Vq im): rne_6 of each."""
    return tuple(int(rne(value, RATE_SHIFT)) for value in sums)


def rate_weight(state, tracker):
    """n of the rate sums: 2 with ADAPT_CTRL.TRK_EN high and S neither DD nor LOCKED, otherwise 1.

    IDLE and WAIT take 2 as well, which writes still in flight meet when
    CTRL.SEQ_EN is cleared. The rotation loop alone is not stable with 2.
    """
    return 2 if tracker and state not in (SEQ_DD, SEQ_LOCKED) else 1


def rate_sum(sums, gradient, weight=1):
    """Rate sums after a rotation write that adds n times the gradient (gp, gq re, gq im) of its beat, within VMAX."""
    return np.clip(fxp.i64(sums) + weight * fxp.i64(gradient), -RATE_MAX, RATE_MAX)


def restart_row(ntaps, count):
    """Start-tap row N loaded by a restart under the active count A: min(2 floor(A / 2) + 1, NTAPS)."""
    if count is None:
        return ntaps
    return min(2 * (int(count) // 2) + 1, ntaps)


def start_taps(p, ntaps, row=None):
    """Start taps of hxx and hyy (16-bit) of the row N, NTAPS unless given, centred in NTAPS taps.

    Up to P = 8 they are a centred unit tap whatever N, above it the low-pass
    taps L(k) of N, zero outside abs(k) <= (N - 1) / 2.
    """
    centre = (ntaps - 1) // 2
    taps = np.zeros(ntaps, dtype=np.int64)
    if p <= SMALL_P_MAX:
        taps[centre] = fxp.TAP_ONE
        return taps
    reach = (ntaps if row is None else row) // 2

    # Hamming-windowed sinc, nearest integers off the centre, the centre making the sum 16384
    def shape(k):
        if abs(k) > START_REACH:
            return 0.0
        sinc = 1.0 if k == 0 else math.sin(math.pi * START_CUTOFF * k) / (math.pi * START_CUTOFF * k)
        return sinc * (0.54 + 0.46 * math.cos(math.pi * k / (START_REACH + 1)))

    offsets = range(-reach, reach + 1)
    total = sum(shape(k) for k in offsets)
    for k in offsets:
        if k:
            taps[centre + k] = int(math.floor(fxp.TAP_ONE * shape(k) / total + 0.5))
    taps[centre] = fxp.TAP_ONE - int(taps.sum())
    return taps


def detector_response(taps_re, taps_im, count):
    """g_f of the singularity detector (1.0 = 4096) as 2x2 re, im [xx, xy, yx, yy]."""
    active = active_taps(taps_re.shape[1], count)
    g_re = clip16(np.where(active, taps_re, 0).sum(axis=1) >> 2)
    g_im = clip16(np.where(active, taps_im, 0).sum(axis=1) >> 2)
    return g_re, g_im


def centroid(taps_re, taps_im):
    """(D, T) of the tap energy about the centre tap, from 16-bit taps (4 x NTAPS)."""
    energy = np.sum((fxp.i64(taps_re) >> 8) ** 2 + (fxp.i64(taps_im) >> 8) ** 2, axis=0)
    offsets = np.arange(energy.size) - (energy.size - 1) // 2
    return int(np.sum(offsets * energy)), int(np.sum(energy))


def centering_request(moment, energy):
    """Whole-symbol centering shift k asked for by (D, T): +1, -1 or 0."""
    if energy <= 0:
        return 0
    if moment >= 2 * energy:
        return 1
    if moment <= -2 * energy:
        return -1
    return 0


def centroid_register(moment, energy):
    return (int(fxp.sat(moment >> 4, 16)) & 0xFFFF) | (min(65535, energy >> 4) << 16)


def shift_rows(acc_re, acc_im, rows, symbols):
    """h'[n] = h[n + 2k] on the given rows, zero filled."""
    acc_re, acc_im = fxp.i64(acc_re).copy(), fxp.i64(acc_im).copy()
    n = acc_re.shape[1]
    k = 2 * symbols
    for row in rows:
        for part in (acc_re, acc_im):
            source = part[row].copy()
            part[row] = 0
            if k >= 0:
                part[row, : n - k] = source[k:]
            else:
                part[row, -k:] = source[: n + k]
    return acc_re, acc_im


def reseed_acc(acc_re, acc_im):
    """Y row from the X row on 24-bit accumulators, negation saturating at 2^23 - 1."""
    def negate(value):
        return fxp.sat(-fxp.i64(value), ACC_W)

    acc_re, acc_im = fxp.i64(acc_re).copy(), fxp.i64(acc_im).copy()
    flip = slice(None, None, -1)
    acc_re[3], acc_im[3] = acc_re[0, flip], negate(acc_im[0, flip])
    acc_re[2], acc_im[2] = negate(acc_re[1, flip]), acc_im[1, flip]
    return acc_re, acc_im
