"""zm_adapt model: working coefficient set, tap window, row operations, pushes.

The adaptation algorithms are not part of the unit specification yet, so the
working set changes only through the window and the row operations.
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
