"""zm_sync model: coarse correlator and search, flywheel tag stage, training check."""

from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel

SEQ_FRAME = 3

IDLE, SEARCH, HOLD, SETTLE, ALIGN, SWAP, FOUND, DECIDE = range(8)
PAIRS = ("XX", "YY", "XY", "YX")
ALIGN_LIMIT = 256
SETTLE_BEATS = 64
# clocks from the mi beat that ends the hold window to its threshold test
# (the last clock of HOLD) and to the first clock of SETTLE or ALIGN
TEST_CLOCKS = 18
ORDER_CLOCKS = 21
# smallest A_S(n0) that can pass the threshold
A_MIN = 256
# mag() of every differential code, and of 63 codes that agree
CODE_MAG = 3
CODE_NORM = CODE_MAG * (fxp.TRN_LEN - 1)


def quadrant(sign_i, sign_q):
    """Quadrant 0..3 of the sign pairs (+,+), (-,+), (-,-), (+,-); 1 is negative."""
    sign_i = np.asarray(sign_i)
    sign_q = np.asarray(sign_q)
    return np.where(sign_q == 0, np.where(sign_i == 0, 0, 1), np.where(sign_i == 1, 2, 3))


def mag(re, im):
    a, b = np.abs(re), np.abs(im)
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def codes(dr, di):
    """Differential codes: (+-3, 0) or (0, +-3) near an axis, (+-2, +-2) near a diagonal."""
    dr, di = np.asarray(dr), np.asarray(di)
    ar, ai = np.abs(dr), np.abs(di)
    axis = 2 * np.minimum(ar, ai) < np.maximum(ar, ai)
    sr = np.where(dr < 0, -1, 1)
    si = np.where(di < 0, -1, 1)
    code_r = np.where(axis, np.where(ar > ai, 3 * sr, 0), 2 * sr)
    code_i = np.where(axis, np.where(ar > ai, 0, 3 * si), 2 * si)
    return code_r, code_i


def reference_steps(seed):
    """u_R[k] for k = 1..63 (index 0 unused)."""
    bits = frame.lfsr_bits(seed & ((1 << fxp.LFSR_W) - 1))
    signs = bits[: 2 * fxp.TRN_LEN].reshape(-1, 2)
    quad = quadrant(signs[:, 0], signs[:, 1])
    steps = np.zeros(fxp.TRN_LEN, dtype=np.int64)
    steps[1:] = (quad[1:] - quad[:-1]) % 4
    return steps


def rotate_quarter(re, im, step):
    """Multiply by (-j)^step, vectorized over step."""
    out_re = np.select([step == 0, step == 1, step == 2], [re, im, -re], -im)
    out_im = np.select([step == 0, step == 1, step == 2], [im, -re, -im], re)
    return out_re, out_im


class SyncModel(UnitModel):
    NAME = "sync"
    INPUTS = (
        "mi_valid", "mi_xi", "mi_xq", "mi_yi", "mi_yq", "mi_tag", "mi_shift",
        "cp_valid", "cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag",
        "cfg_sync_ctrl", "cfg_sync_seed_x", "cfg_sync_seed_y", "seq_state", "seq_clear",
    )
    OUTPUTS = {
        "stream": ("sy_valid", ("sy_xi", "sy_xq", "sy_yi", "sy_yq", "sy_tag")),
        "corr": ("sy_corr_valid", ("sy_corr_re", "sy_corr_im")),
        "shift": ("sy_shift_req", ("sy_shift",)),
        "swap": ("sy_swap_req", ()),
        "yshift": ("sy_yshift_req", ("sy_yshift",)),
        "rebase": ("sy_rebase", ()),
        "check": (("sy_frame_ok", "sy_frame_miss"), ("sy_frame_ok", "sy_frame_miss")),
        "quad": ("sy_quad_valid", ("sy_quad_x", "sy_quad_y")),
    }
    LATENCY = 1

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.beats_sf = fxp.SF_LEN // p
        self.block_beats = max(1, fxp.BLK_LEN // p)
        self.hold_beats = -(-68 // p)
        # beats that only fill the correlator history after it starts
        self.warm_beats = -(-(fxp.TRN_LEN - 2) // p) + 1
        lanes = np.arange(p)[:, None]
        steps = np.arange(1, fxp.TRN_LEN)[None, :]
        # history index of d[n0 + k] for the P candidates of a beat
        self.cand_index = lanes + steps
        self.reset()

    def reset(self):
        self.time = 0
        self.sf = 0
        self.beat_index = None
        self.misses = 0
        self.clear()

    def clear(self):
        self.state = IDLE
        self.found = 0
        self.quad_done = 0
        self.last_sym = np.zeros((2, 2), dtype=np.int64)
        self.diff = np.zeros((2, 2, fxp.TRN_LEN - 1), dtype=np.int64)
        self.position = 0
        self.corr_start = None
        self.order_time = 0
        self.beat_log = deque(maxlen=fxp.TRN_LEN // self.p + self.hold_beats + 4)
        self.check = None
        self.prev_seq = None

    def start_search(self, first_clock):
        """SEARCH from the beat of first_clock on, with an empty correlator."""
        self.state = SEARCH
        self.corr_start = first_clock
        self.warm = 0
        self.last_sym = np.zeros((2, 2), dtype=np.int64)
        self.diff = np.zeros((2, 2, fxp.TRN_LEN - 1), dtype=np.int64)

    # differentials of one beat, both outputs
    def differentials(self, data):
        q = np.stack([data[0::2] >> 4, data[1::2] >> 4], axis=1)
        prev = np.concatenate([self.last_sym[:, :, None], q[:, :, :-1]], axis=2)
        dr = (q[:, 0] * prev[:, 0] + q[:, 1] * prev[:, 1]) >> 6
        di = (q[:, 1] * prev[:, 0] - q[:, 0] * prev[:, 1]) >> 6
        self.last_sym = q[:, :, -1].copy()
        return np.stack([dr, di], axis=1)

    def correlate(self, d, ctrl, seeds):
        """Coarse and full precision sums of the P candidates of this beat for the four pairs."""
        history = np.concatenate([self.diff, d], axis=2)
        self.diff = history[:, :, -(fxp.TRN_LEN - 1):]
        thresh = fxp.field(ctrl, 0, 12)
        results = {}
        for name in PAIRS:
            out = 0 if name[0] == "X" else 1
            steps = reference_steps(seeds[0 if name[1] == "X" else 1])[1:]
            re = history[out, 0][self.cand_index]
            im = history[out, 1][self.cand_index]
            amp = mag(re, im).sum(axis=1)
            code_r, code_i = codes(re, im)
            qr, qi = rotate_quarter(code_r, code_i, steps[None, :])
            q_mag = mag(qr.sum(axis=1), qi.sum(axis=1))
            passed = (q_mag * 4096 > thresh * CODE_NORM) & (amp >= A_MIN)
            rr, ri = rotate_quarter(re, im, steps[None, :])
            results[name] = (rr.sum(axis=1), ri.sum(axis=1), q_mag, passed)
        return results

    def keep_peaks(self, results, first_position):
        """Keep, per pair, the passing candidate with the largest coarse magnitude, the earlier on a tie.

        The full precision sum comes only with the best pair of the beat
        (the earlier pair on a tie), so a kept peak without it has None.
        """
        order = {name: k for k, name in enumerate(PAIRS)}
        beat_peaks = {}
        for name in PAIRS:
            q_mag, passed = results[name][2], results[name][3]
            if passed.any():
                lane = int(np.argmax(np.where(passed, q_mag, -1)))
                beat_peaks[name] = (int(q_mag[lane]), lane)
        if not beat_peaks:
            return
        best = max(beat_peaks, key=lambda name: (beat_peaks[name][0], -order[name]))
        for name, (q_mag, lane) in beat_peaks.items():
            kept = self.peaks.get(name)
            if kept is None or q_mag > kept[2]:
                c_re, c_im = results[name][0][lane], results[name][1][lane]
                total = (int(c_re), int(c_im)) if name == best else None
                self.peaks[name] = (total, q_mag, first_position + lane)

    def beat_of(self, position):
        """(counter index, shift, lane) of the beat that holds a stream position."""
        for start, index, shift in self.beat_log:
            if start <= position < start + self.p:
                return index, shift, position - start
        # A candidate that reaches back before the log (or before the first beat
        # after a clear) is placed by counting back from the oldest logged beat.
        start, index, shift = self.beat_log[0]
        back = (start - position + self.p - 1) // self.p
        return (index - back) % self.beats_sf, shift, position - (start - back * self.p)

    def end_hold(self, ctrl):
        """Choose the winner of the hold window; the order follows after the threshold test."""
        self.state = DECIDE
        self.test_time = self.time + TEST_CLOCKS
        self.order_time = self.time + ORDER_CLOCKS
        order = {name: k for k, name in enumerate(PAIRS)}
        winner = max(self.peaks, key=lambda name: (self.peaks[name][1], -order[name]))
        partner = {"XX": "YY", "YY": "XX", "XY": "YX", "YX": "XY"}[winner]
        if partner in self.peaks and fxp.field(ctrl, 16, 1):
            pos = {name[0]: self.peaks[name][2] for name in (winner, partner)}
            yshift = (pos["Y"] - pos["X"]) % fxp.SF_LEN
            if yshift >= fxp.SF_LEN // 2:
                yshift -= fxp.SF_LEN
            if 1 <= abs(yshift) <= 2:
                self.decision = {"yshift": yshift & 7}
                return
        total, _, n0 = self.peaks[winner]
        assert total is not None, "the winner of a hold window has no full precision sum"
        c_re, c_im = total
        index, shift, lane = self.beat_of(n0)
        self.decision = {
            "corr_re": c_re & 0xFFFFFFFF,
            "corr_im": c_im & 0xFFFFFFFF,
            "shift": (shift + lane) % self.p,
            "base": index + int(shift + lane >= self.p),
            "crossed": winner in ("XY", "YX"),
        }

    def give_order(self):
        """ORDER clock: a Y row shift, or the alignment with its shift request one clock later."""
        decision = self.decision
        if "yshift" in decision:
            self.emit("yshift", {"yshift": decision["yshift"]})
            self.state = SETTLE
            self.settle = 0
            return
        self.shift = decision["shift"]
        self.base = decision["base"]
        self.crossed = decision["crossed"]
        self.emit("corr", {"corr_re": decision["corr_re"], "corr_im": decision["corr_im"]})
        self.state = ALIGN
        self.wait = 0

    def search_beat(self, beat, ctrl, seeds, tag):
        """Correlator and search control for one mimo output beat."""
        if self.state == SETTLE:
            if self.time >= self.order_time:
                self.settle += 1
                if self.settle >= SETTLE_BEATS:
                    self.start_search(self.time + 1)
            return
        if self.state not in (SEARCH, HOLD) or self.time < self.corr_start:
            return
        d = self.differentials(beat.data)
        first = self.position - (fxp.TRN_LEN - 1)
        results = self.correlate(d, ctrl, seeds)
        self.warm += 1
        if self.warm <= self.warm_beats:
            return
        any_pass = any(results[name][3].any() for name in PAIRS)
        if self.state == SEARCH and any_pass:
            self.state = HOLD
            self.peaks = {}
            self.hold_left = self.hold_beats
            self.keep_peaks(results, first)
        elif self.state == HOLD:
            self.keep_peaks(results, first)
            self.hold_left -= 1
            if self.hold_left == 0:
                self.end_hold(ctrl)

    def count(self, tag, mi_shift, ctrl):
        """Flywheel counter, with the rebase of the alignment."""
        if self.beat_index is None:
            index = 0
        else:
            index = (self.beat_index + 1) % self.beats_sf
        rebased = False
        if self.state == SWAP:
            if tag.mark:
                self.state = FOUND
                self.found = 1
            else:
                self.wait += 1
                if self.wait >= ALIGN_LIMIT:
                    self.start_search(self.time + 1)
        elif self.state == ALIGN and self.time <= self.order_time:
            pass
        elif self.state == ALIGN:
            if tag.mark and mi_shift == self.shift:
                index = (index - self.base) % self.beats_sf
                rebased = True
            else:
                self.wait += 1
                if self.wait >= ALIGN_LIMIT:
                    self.start_search(self.time + 1)
        if self.beat_index is not None and index == 0:
            self.sf = (self.sf + 1) & ((1 << fxp.SF_W) - 1)
        self.beat_index = index
        if rebased:
            self.emit("rebase", {})
            self.quad_done = 0
            if self.crossed and fxp.field(ctrl, 17, 1):
                self.emit("swap", {})
                self.state = SWAP
                self.wait = 0
            else:
                self.state = FOUND
                self.found = 1
        return index, rebased

    def training_check(self, beat, tag, ctrl, found):
        if tag.sof and tag.trn:
            self.check = {"next": 1, "counts": np.zeros((2, 4), dtype=np.int64)}
        elif self.check is not None and tag.trn and tag.beat == self.check["next"]:
            self.check["next"] += 1
        else:
            self.check = None
            return
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            bits = np.array([(ref >> k) & 1 for k in range(2 * self.p)]).reshape(-1, 2)
            a_ref = quadrant(bits[:, 0], bits[:, 1])
            sym_i = (beat.data[2 * pol] < 0).astype(np.int64)
            sym_q = (beat.data[2 * pol + 1] < 0).astype(np.int64)
            a_sym = quadrant(sym_i, sym_q)
            self.check["counts"][pol] += np.bincount((a_sym - a_ref) % 4, minlength=4)
        if tag.beat != self.block_beats - 1:
            return
        counts = self.check["counts"]
        self.check = None
        best = counts.argmax(axis=1)
        agree = fxp.field(ctrl, 24, 7)
        passed = bool((counts.max(axis=1) >= agree).all())
        if not found:
            return
        self.emit("check", {"ok": int(passed), "miss": int(not passed)})
        if passed:
            self.quad_done = 1
            self.emit("quad", {"quad_x": int(best[0]), "quad_y": int(best[1])})
        if not passed:
            self.misses = min(self.misses + 1, (1 << 32) - 1)

    def clock(self, rec):
        # the training check sees the found flag as it stood before this clock
        found = self.found
        ctrl = rec["cfg_sync_ctrl"]
        seeds = (rec["cfg_sync_seed_x"], rec["cfg_sync_seed_y"])
        seq = rec["seq_state"]
        if rec["seq_clear"]:
            self.clear()
        else:
            if seq == SEQ_FRAME and self.prev_seq != SEQ_FRAME:
                self.start_search(self.time + 1)
                self.found = 0
            elif seq != SEQ_FRAME and (self.state in (SEARCH, HOLD, SETTLE) or
                                       (self.state == DECIDE and self.time <= self.test_time)):
                self.state = IDLE
            self.prev_seq = seq
            if self.state == DECIDE and self.time == self.order_time - 1:
                self.give_order()
            elif self.state == ALIGN and self.time == self.order_time:
                self.emit("shift", {"shift": self.shift})

        if rec["mi_valid"]:
            beat = self.symbol_beat(rec, "mi", "mi_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            index, _ = self.count(tag, rec["mi_shift"], ctrl)
            self.beat_log.append((self.position, index, rec["mi_shift"]))
            self.search_beat(beat, ctrl, seeds, tag)
            self.position += self.p
            out = frame.frame_tag(self.p, self.sf, index, seeds[0] & 0x7FFFFF, seeds[1] & 0x7FFFFF)
            out.token, out.slip, out.mark, out.moved = tag.token, tag.slip, tag.mark, tag.moved
            self.emit("stream", self.symbol_event(frame.Beat(beat.data, out.encode(self.p))))

        if rec["cp_valid"]:
            beat = self.symbol_beat(rec, "cp", "cp_tag")
            self.training_check(beat, frame.Tag.decode(beat.side, self.p), ctrl, found)
        self.time += 1

    def observe(self, stream, rec):
        if stream == "stream":
            return self.symbol_event(self.symbol_beat(rec, "sy", "sy_tag"))
        if stream == "corr":
            return {"corr_re": rec["sy_corr_re"], "corr_im": rec["sy_corr_im"]}
        if stream == "shift":
            return {"shift": rec["sy_shift"]}
        if stream == "yshift":
            return {"yshift": rec["sy_yshift"]}
        if stream == "check":
            return {"ok": rec["sy_frame_ok"], "miss": rec["sy_frame_miss"]}
        if stream == "quad":
            return {"quad_x": rec["sy_quad_x"], "quad_y": rec["sy_quad_y"]}
        return {}
