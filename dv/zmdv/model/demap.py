"""zm_demap model: max-log LLRs, pilot noise variance and the output stream."""

from collections import deque

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage

SEQ_DD = 7
SEQ_LOCKED = 8
ESTIMATING = (SEQ_DD, SEQ_LOCKED)

QAM_A = 324
SCALE_16QAM = 4 * QAM_A
SCALE_QPSK = 4 * frame.QPSK_LEVEL
S_RESET = 16384
RECIP_DELAY = 30
# clocks from a reference beat entering to the error power summed, at P = 1
TERM_DELAY = 5
SCALE_DELAY = 3
SCALE_SLACK = 4
S_MAX = (1 << 24) - 1


def distance_terms(y, fmt):
    """u of every bit, shape (..., 4), for one polarization's I and Q."""
    yi, yq = y
    if fmt == frame.FMT_QPSK:
        zero = np.zeros_like(yi)
        return np.stack([yi, yq, zero, zero], axis=-1)

    def sign_term(v):
        return np.where(v > 648, 2 * (v - QAM_A), np.where(v < -648, 2 * (v + QAM_A), v))

    return np.stack([sign_term(yi), np.abs(yi) - 648, sign_term(yq), np.abs(yq) - 648], axis=-1)


def llr(u, scale):
    return np.clip((fxp.i64(u) * scale + (1 << 17)) >> 18, -fxp.LLR_MAX, fxp.LLR_MAX)


def scale_word(gain, recip, fmt):
    factor = SCALE_16QAM if fmt == frame.FMT_16QAM else SCALE_QPSK
    return min(65535, (gain * recip * factor + (1 << 13)) >> 14)


def error_power(data, pol, ref, lanes, fmt):
    """Error powers of the first `lanes` lanes against the reference corners."""
    level = frame.corner_level(fmt)
    bits = np.array([(ref >> k) & 1 for k in range(2 * lanes)], dtype=np.int64).reshape(-1, 2)
    ref_i = np.where(bits[:, 0] == 1, -level, level)
    ref_q = np.where(bits[:, 1] == 1, -level, level)
    e_i = fxp.sat(data[2 * pol, :lanes] - ref_i, fxp.SW)
    e_q = fxp.sat(data[2 * pol + 1, :lanes] - ref_q, fxp.SW)
    return e_i * e_i + e_q * e_q


def reference_term(data, tag, pol, p, fmt):
    """Block-sum term of a pilot beat, lane 0 alone, as demap and mon form it."""
    ref = tag.ref_x if pol == 0 else tag.ref_y
    return int(error_power(data, pol, ref, 1, fmt)[0])


class DemapModel(UnitModel):
    NAME = "demap"
    INPUTS = (
        "cp_valid", "cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag",
        "cm_pend_format", "cfg_demap_ctrl", "seq_state",
    )
    OUTPUTS = {
        "stream": ("llr_valid", ("llr_sof", "llr_format", "llr_data")),
        "token": ("dm_tok", ()),
        "sigma_x": ("~dm_sigma_x", ("dm_sigma_x",)),
        "sigma_y": ("~dm_sigma_y", ("dm_sigma_y",)),
    }
    LATENCY = 4

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        # The block ends once the last beat's error power is summed, and the
        # reciprocal starts on the next clock.
        self.start_delay = TERM_DELAY + (fxp.lane_w(p) + 1) // 2 + 1
        self.reset()

    def reset(self):
        self.time = 0
        self.commit = CommitStage({"format": frame.FMT_QPSK})
        self.sigma = [S_RESET, S_RESET]
        self.recip = [S_RESET, S_RESET]
        self.shown = [None, None]
        self.set_sigma(0, S_RESET)
        self.set_sigma(1, S_RESET)
        self.block = [0, 0]
        self.count = 0
        # (clock, block means): blocks whose last error power is summed in that clock
        self.block_due = deque()
        self.recip_due = deque()
        # (clock, gain, recip x, recip y): values whose scale is in use from clock + 3
        self.scale_log = deque()

    def set_sigma(self, pol, value):
        self.sigma[pol] = value
        if value != self.shown[pol]:
            self.shown[pol] = value
            self.emit(("sigma_x", "sigma_y")[pol], {("sigma_x", "sigma_y")[pol]: value})

    def scales(self, t, gain):
        """Candidate (gain, recip x, recip y) for a beat entering in clock t.

        The specification does not say in which clock of the pipeline a beat
        takes its scale, so every value in use within SCALE_SLACK clocks of
        the nominal one is accepted.
        """
        early = t - SCALE_DELAY - SCALE_SLACK
        settled = [entry for entry in self.scale_log if entry[0] <= early]
        changing = [entry for entry in self.scale_log if early < entry[0] <= t]
        options = [settled[-1][1:]] if settled else []
        options += [entry[1:] for entry in changing]
        for due, sigma in self.recip_due:
            if due <= t + SCALE_SLACK:
                recip = [int(fxp.recip(s, 28, 16)) for s in sigma]
                options.append((gain, recip[0], recip[1]))
        return list(dict.fromkeys(options))

    def log_scale(self, t, gain):
        value = (t, gain, self.recip[0], self.recip[1])
        if not self.scale_log or self.scale_log[-1][1:] != value[1:]:
            self.scale_log.append(value)
        while len(self.scale_log) > 2 and self.scale_log[1][0] <= t - SCALE_DELAY - SCALE_SLACK:
            self.scale_log.popleft()

    def noise(self, beat, tag, fmt, ctrl, t):
        # Take the pilots alone. A training is judged only after its beats
        # have entered demap.
        if not tag.plt:
            return
        shift = min(10, max(5, fxp.field(ctrl, 8, 4)))
        # a block that already holds the length, which was lowered, is dropped
        if self.count >= 1 << shift:
            self.block = [0, 0]
            self.count = 0
        for pol in range(2):
            self.block[pol] += reference_term(beat.data, tag, pol, self.p, fmt)
        self.count += 1
        if self.count < (1 << shift):
            return
        means = tuple(min(self.block[pol] >> shift, S_MAX) for pol in range(2))
        self.block = [0, 0]
        self.count = 0
        self.block_due.append((t + self.start_delay - 1, means))

    def clock(self, rec):
        t = self.time
        ctrl = rec["cfg_demap_ctrl"]
        state = rec["seq_state"]
        gain = fxp.field(ctrl, 0, 5)
        self.ctrl = ctrl

        # Outside DD and LOCKED the estimate returns to its initial value, and
        # a block end or reciprocal result that falls there is dropped.
        while self.block_due and self.block_due[0][0] <= t:
            _, means = self.block_due.popleft()
            if state in ESTIMATING:
                self.set_sigma(0, means[0])
                self.set_sigma(1, means[1])
                self.recip_due.append((t + 1 + RECIP_DELAY, means))
        while self.recip_due and self.recip_due[0][0] <= t:
            _, sigma = self.recip_due.popleft()
            if state in ESTIMATING:
                self.recip = [int(fxp.recip(s, 28, 16)) for s in sigma]
        if state not in ESTIMATING:
            self.set_sigma(0, S_RESET)
            self.set_sigma(1, S_RESET)
            self.recip = [S_RESET, S_RESET]
            self.block = [0, 0]
            self.count = 0
        self.log_scale(t, gain)

        if rec["cp_valid"]:
            beat = self.symbol_beat(rec, "cp", "cp_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            fmt = self.commit.beat(tag.token, {"format": rec["cm_pend_format"]})["format"]
            if tag.token:
                self.emit("token", {})
            if state == SEQ_LOCKED:
                self.emit("stream", self.output_event(beat, tag, fmt, t))
            if state in ESTIMATING:
                self.noise(beat, tag, fmt, ctrl, t)
        self.time += 1

    def output_event(self, beat, tag, fmt, t):
        events = []
        for gain, recip_x, recip_y in self.scales(t, fxp.field(self.ctrl, 0, 5)):
            data = np.zeros((2, self.p, 4), dtype=np.int64)
            for pol, recip in ((0, recip_x), (1, recip_y)):
                u = distance_terms((beat.data[2 * pol], beat.data[2 * pol + 1]), fmt)
                data[pol] = llr(u, scale_word(gain, recip, fmt))
            events.append({"sof": tag.sof, "format": fmt, "llr": data.reshape(-1)})
        event = events[-1]
        if len(events) > 1:
            event["_alt"] = events[:-1]
        return event

    def observe(self, stream, rec):
        if stream == "stream":
            return {
                "sof": rec["llr_sof"],
                "format": rec["llr_format"],
                "llr": frame.unpack_llr(rec["llr_data"], self.p).reshape(-1),
            }
        if stream == "sigma_x":
            return {"sigma_x": rec["dm_sigma_x"] & S_MAX}
        if stream == "sigma_y":
            return {"sigma_y": rec["dm_sigma_y"] & S_MAX}
        return {}
