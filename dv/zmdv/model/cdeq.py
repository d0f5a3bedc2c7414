"""zm_cdeq model: overlap-save CD filter and coefficient window."""

import math
from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

INT_W = 16
TABLE = 256
C_TABLE = np.floor(16384 * np.cos(2 * math.pi * np.arange(TABLE // 2) / TABLE) + 0.5).astype(np.int64)
S_TABLE = np.floor(16384 * np.sin(2 * math.pi * np.arange(TABLE // 2) / TABLE) + 0.5).astype(np.int64)

WIN_BANK_BIT = 9
WIN_INDEX_W = 9


def rnd1(value):
    """Halving with round half up."""
    return (fxp.i64(value) + 1) >> 1


def bitrev(p, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (p & 1)
        p >>= 1
    return out


class Transform:
    """Fixed-point forward and inverse transforms of one size."""

    def __init__(self, n):
        self.n = n
        self.stages = n.bit_length() - 1
        self.rev = np.array([bitrev(p, self.stages) for p in range(n)])
        self.plan = []
        for s in range(self.stages):
            h = n >> (s + 1)
            top = np.array([b + j for b in range(0, n, 2 * h) for j in range(h)])
            twid = np.array([j * 128 // h for b in range(0, n, 2 * h) for j in range(h)])
            self.plan.append((top, top + h, twid))
        self.iplan = []
        for s in range(self.stages):
            h = 1 << s
            top = np.array([b + j for b in range(0, n, 2 * h) for j in range(h)])
            twid = np.array([j * 128 // h for b in range(0, n, 2 * h) for j in range(h)])
            self.iplan.append((top, top + h, twid, s in (2, 4, 6)))

    def forward(self, re, im):
        """Radix-2 DIF with halving, natural in, bit-reversed out."""
        re, im = re.copy(), im.copy()
        for top, bottom, twid in self.plan:
            ar, ai = re[..., top], im[..., top]
            br, bi = re[..., bottom], im[..., bottom]
            re[..., top] = fxp.sat(rnd1(ar + br), INT_W)
            im[..., top] = fxp.sat(rnd1(ai + bi), INT_W)
            dr = fxp.sat(rnd1(ar - br), INT_W)
            di = fxp.sat(rnd1(ai - bi), INT_W)
            re[..., bottom], im[..., bottom] = fxp.cmul(dr, di, C_TABLE[twid], -S_TABLE[twid], 14, INT_W)
        return re, im

    def inverse(self, re, im):
        """Radix-2 DIT, bit-reversed in, natural out, halving on stages 2, 4, 6."""
        re, im = re.copy(), im.copy()
        for top, bottom, twid, halve in self.iplan:
            ar, ai = re[..., top], im[..., top]
            tr, ti = fxp.cmul(re[..., bottom], im[..., bottom], C_TABLE[twid], S_TABLE[twid], 14, INT_W)
            if halve:
                re[..., top] = fxp.sat(rnd1(ar + tr), INT_W)
                im[..., top] = fxp.sat(rnd1(ai + ti), INT_W)
                re[..., bottom] = fxp.sat(rnd1(ar - tr), INT_W)
                im[..., bottom] = fxp.sat(rnd1(ai - ti), INT_W)
            else:
                re[..., top] = fxp.sat(ar + tr, INT_W)
                im[..., top] = fxp.sat(ai + ti, INT_W)
                re[..., bottom] = fxp.sat(ar - tr, INT_W)
                im[..., bottom] = fxp.sat(ai - ti, INT_W)
        return re, im


def output_scale(p, z):
    """Scale an inverse-transform point back to the 12-bit sample level."""
    if p == 4:
        return fxp.sat(rnd1(z), fxp.SW)
    if p == 64:
        return fxp.sat(2 * z, fxp.SW)
    return fxp.sat(z, fxp.SW)


def filter_frame(transform, p, frame_re, frame_im, coef_re, coef_im):
    """Output lanes of one overlap-save frame; arrays have polarization first."""
    vr, vi = transform.forward(8 * frame_re, 8 * frame_im)
    hr = coef_re[transform.rev]
    hi = coef_im[transform.rev]
    ur, ui = fxp.cmul(vr, vi, hr, hi, 11, INT_W)
    zr, zi = transform.inverse(ur, ui)
    return output_scale(p, zr[..., 2 * p :]), output_scale(p, zi[..., 2 * p :])


class CdeqModel(UnitModel):
    NAME = "cdeq"
    INPUTS = (
        "ig_valid", "ig_xi", "ig_xq", "ig_yi", "ig_yq", "ig_sb",
        "cm_pend_cd_bank", "cm_bank_lock",
        "cd_win_req", "cd_win_we", "cd_win_addr", "cd_win_wdata",
    )
    OUTPUTS = {
        "stream": ("cd_valid", ("cd_xi", "cd_xq", "cd_yi", "cd_yq", "cd_sb")),
        "window": ("cd_win_ack", ("cd_win_rdata", "cd_win_err")),
    }

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.n = 4 * p
        self.stages = self.n.bit_length() - 1
        self.LATENCY = 8 * self.stages + 5
        self.transform = Transform(self.n)
        self.reset()

    def reset(self):
        self.time = 0
        self.history = np.zeros((4, 2 * self.p), dtype=np.int64)
        self.banks = np.zeros((2, 2, self.n), dtype=np.int64)
        self.banks[:, 0, :] = fxp.CD_ONE
        self.commit = CommitStage({"bank": 0})
        self.token_log = []
        self.pending = deque()
        self.writes = deque()
        self.busy_until = -1

    def write_coef(self, bank, index, word):
        self.banks[bank, 0, index] = fxp.sfield(word, 0, fxp.CD_W)
        self.banks[bank, 1, index] = fxp.sfield(word, 16, fxp.CD_W)

    def selects(self, t):
        """(input select, multiply select) seen in clock t."""
        input_sel = 0
        mul_sel = 0
        for u, bank in self.token_log:
            if u < t:
                input_sel = bank
            if u + 4 * self.stages <= t:
                mul_sel = bank
        return input_sel, mul_sel

    def window(self, rec):
        t = self.time
        if t <= self.busy_until or not rec["cd_win_req"]:
            return
        self.busy_until = t + 3
        addr = rec["cd_win_addr"]
        bank = (addr >> WIN_BANK_BIT) & 1
        index = addr & ((1 << WIN_INDEX_W) - 1)
        write = rec["cd_win_we"]
        err = (addr >> 10) & 3 or index >= self.n
        if write and not err:
            err = rec["cm_bank_lock"] or bank in self.selects(t)
        rdata = 0
        if not err and not write:
            rdata = self.read_coef(bank, index)
        if write and not err:
            self.writes.append((t + 2, bank, index, rec["cd_win_wdata"]))
        self.emit("window", {"ack_clock": t + 3, "rdata": rdata if not err else 0, "err": int(bool(err))})

    def read_coef(self, bank, index):
        re = int(self.banks[bank, 0, index]) & 0xFFF
        im = int(self.banks[bank, 1, index]) & 0xFFF
        return re | (im << 16)

    def apply_writes(self, t):
        while self.writes and self.writes[0][0] <= t:
            _, bank, index, word = self.writes.popleft()
            self.write_coef(bank, index, word)

    def compute(self, t):
        while self.pending and self.pending[0][0] + 4 * self.stages <= t:
            _, data, side, bank = self.pending.popleft()
            self.emit_beat(data, side, bank)

    def emit_beat(self, data, side, bank):
        frame_data = np.concatenate([data[0], data[1]], axis=1)
        coef_re, coef_im = self.banks[bank]
        out_re, out_im = filter_frame(
            self.transform, self.p, frame_data[0::2], frame_data[1::2], coef_re, coef_im
        )
        out = np.stack([out_re[0], out_im[0], out_re[1], out_im[1]])
        beat = frame.Beat(out, side)
        self.emit("stream", self.sample_event(beat))

    def clock(self, rec):
        t = self.time
        self.apply_writes(t)
        self.compute(t)
        self.window(rec)
        if rec["ig_valid"]:
            beat = self.sample_beat(rec, "ig", "ig_sb")
            token = frame.sb_fields(beat.side)["token"]
            active = self.commit.beat(token, {"bank": rec["cm_pend_cd_bank"]})
            if token:
                self.token_log.append((t, active["bank"]))
            data = np.stack([self.history, beat.data])
            self.history = beat.data.copy()
            self.pending.append((t, data, beat.side, active["bank"]))
        self.time += 1

    def flush(self):
        """Compute every beat still waiting for its coefficient stage."""
        self.compute(self.time + 4 * self.stages)

    def observe(self, stream, rec):
        if stream == "stream":
            return self.sample_event(self.sample_beat(rec, "cd", "cd_sb"))
        return {"ack_clock": rec["_clock"], "rdata": rec["cd_win_rdata"], "err": rec["cd_win_err"]}
