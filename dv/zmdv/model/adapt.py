"""zm_adapt model: working coefficient set, tap window, row operations, pushes.

The chain model changes the working set only through the window and the row
operations. The update rules below are checked against the RTL at the unit
level (test_adapt_update_rules), and the chain model does not apply them, so a
top-level run with the adaptation on cannot compare zm_adapt's tap loads.
"""

from collections import deque

import numpy as np

from . import fxp
from .base import UnitModel
from .commit import CommitStage

OP_CLEAR, OP_RESEED, OP_SWAP, OP_YSHIFT = range(4)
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
}


def neg(value):
    return fxp.sat(-fxp.i64(value), fxp.TAP_W)


def clip16(value):
    return fxp.sat(value, 16)


class AdaptModel(UnitModel):
    NAME = "adapt"
    INPUTS = (
        "mi_valid", "mi_tag", "cm_pend_taps", "cfg_ctrl", "cfg_adapt_ctrl",
        "seq_clear", "seq_reseed", "sy_swap_req", "sy_yshift_req", "sy_yshift_dir",
        "ad_win_req", "ad_win_we", "ad_win_addr", "ad_win_wdata",
        "mi_reg_valid", "mi_reg_xi", "mi_reg_xq", "mi_reg_yi", "mi_reg_yq", "fo_valid", "fo_phase",
        "cp_pre_valid", "cp_pre_xi", "cp_pre_xq", "cp_pre_yi", "cp_pre_yq", "cp_pre_phase_x", "cp_pre_phase_y",
        "cp_pre_tag",
    )
    OUTPUTS = {
        "taps": ("ad_taps_load", ("ad_taps_re", "ad_taps_im", "ad_taps_mark", "ad_reseed_done")),
        "trk": ("ad_trk_load", ("ad_trk_re", "ad_trk_im")),
        "rot": ("ad_rot_load", ("ad_rot_re", "ad_rot_im")),
        "window": ("ad_win_ack", ("ad_win_rdata", "ad_win_err")),
        "singular": ("ad_singular", ()),
        "converged": ("~ad_converged", ("ad_converged",)),
    }

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.centre = (ntaps - 1) // 2
        self.reset()

    def reset(self):
        self.time = 0
        self.taps_re, self.taps_im = self.reset_taps()
        self.trk_re, self.trk_im = self.identity()
        self.rot_re, self.rot_im = self.identity()
        self.pending = set()
        self.new_requests = set()
        self.strobes = deque()
        self.busy_until = -1
        self.ack_clock = None
        self.yshift = 0
        self.commit = CommitStage({"taps": self.ntaps})
        self.detect = deque([(0, 256)] * DETECT_DELAY, maxlen=DETECT_DELAY + 1)
        self.level = 0
        self.converged = None
        self.converged_q = 0

    def reset_taps(self):
        re = np.zeros((4, self.ntaps), dtype=np.int64)
        re[0, self.centre] = fxp.TAP_ONE
        re[3, self.centre] = fxp.TAP_ONE
        return re, np.zeros((4, self.ntaps), dtype=np.int64)

    @staticmethod
    def identity():
        return np.array([fxp.TAP_ONE, 0, 0, fxp.TAP_ONE], dtype=np.int64), np.zeros(4, dtype=np.int64)

    def idle(self, t):
        return not self.pending and t > self.busy_until

    def start_push(self, t, sets, mark, reseed=False):
        snapshot = (self.taps_re.copy(), self.taps_im.copy(), self.trk_re.copy(), self.trk_im.copy(),
                    self.rot_re.copy(), self.rot_im.copy())
        last = t
        if sets & PUSH_ROT:
            self.strobes.append((t + ROT_DELAY, "rot", snapshot, 0, 0))
            last = max(last, t + ROT_DELAY)
        if sets & PUSH_TAPS:
            self.strobes.append((t + TAPS_DELAY, "taps", snapshot, mark, int(reseed)))
            last = max(last, t + TAPS_DELAY)
        if sets & PUSH_TRK:
            self.strobes.append((t + TRK_DELAY, "trk", snapshot, 0, 0))
            last = max(last, t + TRK_DELAY)
        self.busy_until = max(self.busy_until, last)

    def row_operation(self, op):
        n = self.ntaps
        re, im = self.taps_re, self.taps_im
        if op == OP_CLEAR:
            self.taps_re, self.taps_im = self.reset_taps()
            self.trk_re, self.trk_im = self.identity()
            self.rot_re, self.rot_im = self.identity()
        elif op == OP_RESEED:
            flip = np.arange(n - 1, -1, -1)
            new_re, new_im = re.copy(), im.copy()
            new_re[3], new_im[3] = re[0, flip], neg(im[0, flip])
            new_re[2], new_im[2] = neg(re[1, flip]), im[1, flip]
            self.taps_re, self.taps_im = new_re, new_im
            m_re, m_im = self.trk_re.copy(), self.trk_im.copy()
            m_re[2], m_im[2] = neg(self.trk_re[1]), self.trk_im[1]
            m_re[3], m_im[3] = self.trk_re[0], neg(self.trk_im[0])
            self.trk_re, self.trk_im = m_re, m_im
        elif op == OP_SWAP:
            order = [2, 3, 0, 1]
            self.taps_re, self.taps_im = re[order].copy(), im[order].copy()
            m_order = [3, 2, 1, 0]
            self.trk_re, self.trk_im = self.trk_re[m_order].copy(), self.trk_im[m_order].copy()
        elif op == OP_YSHIFT:
            direction = self.yshift_dir
            new_re, new_im = re.copy(), im.copy()
            for row in (2, 3):
                new_re[row] = 0
                new_im[row] = 0
                if direction == 0:
                    new_re[row, 2:] = re[row, :-2]
                    new_im[row, 2:] = im[row, :-2]
                else:
                    new_re[row, :-2] = re[row, 2:]
                    new_im[row, :-2] = im[row, 2:]
            self.taps_re, self.taps_im = new_re, new_im
            self.yshift = max(-8, min(7, self.yshift + (1 if direction == 0 else -1)))

    def window(self, rec, t, owner):
        if not rec["ad_win_req"] or t == self.ack_clock or not self.idle(t):
            return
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
            re, im = fxp.sfield(word, 0, 16), fxp.sfield(word, 16, 16)
            if index < 128:
                self.taps_re[f, n], self.taps_im[f, n] = re, im
            elif index < WORD_ROT:
                self.trk_re[index - WORD_TRK], self.trk_im[index - WORD_TRK] = re, im
            elif index < WORD_PUSH:
                self.rot_re[index - WORD_ROT], self.rot_im[index - WORD_ROT] = re, im
            else:
                sets = word & 7
                if sets:
                    self.start_push(t, sets, 0)
        elif not err:
            if index < 128:
                re, im = self.taps_re[f, n], self.taps_im[f, n]
            elif index < WORD_ROT:
                re, im = self.trk_re[index - WORD_TRK], self.trk_im[index - WORD_TRK]
            elif index < WORD_PUSH:
                re, im = self.rot_re[index - WORD_ROT], self.rot_im[index - WORD_ROT]
            else:
                re, im = 0, 0
            rdata = (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)
        self.emit("window", {"clock": t + 1, "rdata": rdata if not err else 0, "err": int(err)})
        return True

    def detector(self, rec):
        half = self.commit["taps"] // 2
        active = np.abs(np.arange(self.ntaps) - self.centre) <= half
        g_re = clip16(np.where(active, self.taps_re, 0).sum(axis=1) >> 2)
        g_im = clip16(np.where(active, self.taps_im, 0).sum(axis=1) >> 2)
        dv_re = g_re[0] * g_re[3] - g_im[0] * g_im[3] - (g_re[1] * g_re[2] - g_im[1] * g_im[2])
        dv_im = g_re[0] * g_im[3] + g_im[0] * g_re[3] - (g_re[1] * g_im[2] + g_im[1] * g_re[2])
        d_re, d_im = clip16(dv_re >> 16), clip16(dv_im >> 16)
        return int(max(abs(d_re), abs(d_im)))

    def clock(self, rec):
        t = self.time
        owner = fxp.field(rec["cfg_ctrl"], 1, 1)

        # load strobes due in this clock
        while self.strobes and self.strobes[0][0] <= t:
            when, kind, snap, mark, reseed = self.strobes.popleft()
            taps_re, taps_im, trk_re, trk_im, rot_re, rot_im = snap
            if kind == "taps":
                self.emit("taps", {"clock": when, "taps_re": taps_re.reshape(-1), "taps_im": taps_im.reshape(-1),
                                   "mark": mark, "reseed": reseed})
            elif kind == "trk":
                self.emit("trk", {"clock": when, "trk_re": trk_re, "trk_im": trk_im})
            else:
                self.emit("rot", {"clock": when, "rot_re": rot_re, "rot_im": rot_im})

        # window access first, then a pending row operation
        self.pending |= self.new_requests
        self.new_requests = set()
        seen = self.window(rec, t, owner)
        if not seen and self.pending and t > self.busy_until:
            op = min(self.pending)
            self.pending.discard(op)
            self.row_operation(op)
            sets, mark = OP_PUSH[op]
            self.start_push(t, sets, mark, op == OP_RESEED)

        # requests of this clock become pending from the next one
        if rec["seq_clear"]:
            if owner:
                self.new_requests.add(OP_CLEAR)
            self.pending -= {OP_RESEED, OP_SWAP, OP_YSHIFT}
            self.yshift = 0
        if rec["seq_reseed"]:
            self.new_requests.add(OP_RESEED)
        if rec["sy_swap_req"]:
            self.new_requests.add(OP_SWAP)
        if rec.get("sy_yshift_req"):
            self.new_requests.add(OP_YSHIFT)
            self.yshift_dir = int(rec.get("sy_yshift_dir", 0))

        # commit stage and singularity detector
        if rec["mi_valid"]:
            token = (rec["mi_tag"] >> 0) & 1
            self.commit.beat(token, {"taps": rec["cm_pend_taps"]})
        self.detect.append((owner, self.detector(rec)))
        threshold = fxp.field(rec["cfg_adapt_ctrl"], 0, 8)
        magnitude = self.detect[0][1]
        level = int(bool(owner and threshold and magnitude < threshold))
        if level and not self.level:
            self.emit("singular", {})
        self.level = level
        # ad_converged is a register that leaves reset low
        converged = self.converged_q
        self.converged_q = int(not owner)
        if converged != self.converged:
            self.converged = converged
            self.emit("converged", {"converged": converged})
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
            return {"converged": rec["ad_converged"]}
        return {}


# adaptation arithmetic

ACC_W = 24
ACC_SHIFT = 8
MODE_NONE, MODE_CMA, MODE_RDE, MODE_DD = range(4)
QPSK, QAM16 = 0, 1
CMA_RADIUS = {QPSK: 1048576, QAM16: 1384120}
RDE_EDGES = (629146, 1468006)
RDE_RADII = (209715, 1048576, 1887437)
REF_LEVEL = {QPSK: 724, QAM16: 972}
QAM_INNER = 324
QAM_EDGE = 648
SEQ_IDLE, SEQ_WAIT, SEQ_CMA, SEQ_FRAME, SEQ_FOE, SEQ_CPR, SEQ_RDE, SEQ_DD, SEQ_LOCKED = range(9)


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


def modes(state, fmt):
    """FIR error and the FIR's blind error of a registered sequencer state."""
    if state in (SEQ_IDLE, SEQ_WAIT):
        return MODE_NONE, MODE_NONE
    blind = MODE_CMA if state in (SEQ_CMA, SEQ_FRAME) or fmt == QPSK else MODE_RDE
    fir = MODE_DD if state in (SEQ_DD, SEQ_LOCKED) else blind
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


def fir_write(acc_re, acc_im, sum_re, sum_im, mu, lanes_log2, block_log2, leak, active):
    """Accumulators after a block end: leakage, rounded block sum, inactive taps cleared."""
    shift = mu + lanes_log2 + block_log2 - 2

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


def tracker_step(x, y, dq_x, dq_y, m_re, m_im, lanes_log2):
    """Tracker increment X = A * M before the rounding shift (re, im of m00 .. m11)."""
    xi, xq = fxp.i64(x[0]), fxp.i64(x[1])
    yi, yq = fxp.i64(y[0]), fxp.i64(y[1])
    y00 = fxp.sat(rnd(xi * xi + xq * xq, 7), 16)
    y11 = fxp.sat(rnd(yi * yi + yq * yq, 7), 16)
    y01_re = fxp.sat(rnd(xi * yi + xq * yq, 7), 16)
    y01_im = fxp.sat(rnd(xq * yi - xi * yq, 7), 16)
    y10_re = y01_re
    y10_im = fxp.sat(rnd(xi * yq - xq * yi, 7), 16)
    dq_x, dq_y = fxp.i64(dq_x), fxp.i64(dq_y)
    zero = np.zeros_like(y00)
    parts = ((dq_x, y00, zero), (dq_x, y01_re, y01_im), (dq_y, y10_re, y10_im), (dq_y, y11, zero))
    a_re, a_im = [], []
    for dq, re, im in parts:
        a_re.append(fxp.sat(np.sum((dq * re) >> 13) >> lanes_log2, 16))
        a_im.append(fxp.sat(np.sum((dq * im) >> 13) >> lanes_log2, 16))
    return cmatmul(a_re, a_im, m_re, m_im)


def matrix_write(acc_re, acc_im, step_re, step_im, mu_trk):
    """Tracker or rotation accumulators after adding a rounded increment."""
    shift = mu_trk + 6
    return (fxp.sat(fxp.i64(acc_re) + rnd(step_re, shift), ACC_W),
            fxp.sat(fxp.i64(acc_im) + rnd(step_im, shift), ACC_W))


def detector_response(taps_re, taps_im, count):
    """g_f of the singularity detector (1.0 = 4096) as 2x2 re, im [xx, xy, yx, yy]."""
    active = active_taps(taps_re.shape[1], count)
    g_re = clip16(np.where(active, taps_re, 0).sum(axis=1) >> 2)
    g_im = clip16(np.where(active, taps_im, 0).sum(axis=1) >> 2)
    return g_re, g_im


def rotation_q(m_re, m_im, g_re, g_im):
    """Q, which approximates (M G)^H: Q[i][j] from N[j][i] of the exact N = M G.

    The imaginary part is taken as sat16(-floor(Im N / 2^12)), the
    conjugate, as the text around the formula states.
    """
    n_re, n_im = cmatmul(m_re, m_im, g_re, g_im)
    order = [0, 2, 1, 3]
    return clip16(n_re[order] >> 12), clip16(-(n_im[order] >> 12))


def rotation_step(ex, ey, ux, uy, q_re, q_im, r_re, r_im, lanes_log2):
    """Rotation increment X = T * Rm before the rounding shift.

    ex, ey are the blind errors before the tracker and ux, uy the centre-tap
    regressors, each a (re, im) pair of lane arrays.
    """
    s_re, s_im = [], []
    for e in (ex, ey):
        for u in (ux, uy):
            er, ei = fxp.i64(e[0]), fxp.i64(e[1])
            ur, ui = fxp.i64(u[0]), fxp.i64(u[1])
            s_re.append(fxp.sat(np.sum(er * ur + ei * ui) >> (6 + lanes_log2), 16))
            s_im.append(fxp.sat(np.sum(ei * ur - er * ui) >> (6 + lanes_log2), 16))
    t_re, t_im = cmatmul(q_re, q_im, s_re, s_im)
    t_re, t_im = clip16(t_re >> 14), clip16(t_im >> 14)
    return cmatmul(t_re, t_im, r_re, r_im)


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
