"""zm_mon model: loss of signal and lock, pilot SNR and EVM, training BER, frequency split and capture."""

import math

import numpy as np

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage
from .demap import reference_term

DD, LOCKED = 7, 8
LOL_STATES = (DD, LOCKED)
WATCHDOG_MAX = (1 << 24) - 1

# dead input check: sample lanes checked, consecutive dead beats, clocks from the beat to its class
DEAD_LANES = 4
DEAD_BEATS = 4
DEAD_CLASS_CLOCKS = 3
ADC_RAILS = (-128, 127)

# frame doubt: clocks after the last training beat that a check stays open without a result
CHECK_WAIT = 16
EVM_SHIFT_MAX = 10
# longest EVM block in DD, as a shift
DD_EVM_SHIFT_MAX = 3

# MON_STATUS fields checked clock for clock
ST_LOS, ST_LOS_LOW, ST_LOS_CLIP, ST_WATCHDOG, ST_LOL, ST_LOL_MISS, ST_LOL_EVM, ST_LOL_SLIP = range(8)
ST_MISSES = 8
ST_LOS_DEAD = 12
ST_LOL_HOLD = 13
ST_EVM_VALID = 14
STATUS_CHECKED = 0x7FFF

# measurement windows
SNR_MAX = (1 << 24) - 1
EVM_MAX = (1 << 16) - 1
LEVEL_LIMIT = 648
PILOTS_PER_FRAME = fxp.BLOCKS
PUBLISH_CLOCKS = 64
FREQ_W = 24
COARSE_DELAY = 9

# capture
IDLE, ARMED, POST, DONE = 0, 1, 2, 3
CMD_ARM, CMD_TRIGGER, CMD_ABORT = 1, 2, 4
TRIG_HOST, TRIG_LOL, TRIG_SLIP, TRIG_LOS, TRIG_COMMIT = 1, 2, 3, 4, 5
EN_LOL, EN_SLIP, EN_LOS, EN_COMMIT = 4, 5, 6, 7
CAP_ENTRIES = 4096
DONE_CLOCKS = 3
WINDOW_CLOCKS = 3
ST_CAPTURE = 24
ANY_CLOCK = -1

# word index of each register on mo_regs
RO_NAMES = ("snr_x", "snr_y", "evm", "mse_x", "mse_y", "meas_status", "ber_x", "ber_y", "ber_bits",
            "freq_coarse", "freq_fine", "cap_status", "cap_frame")
RO = {name: index for index, name in enumerate(RO_NAMES)}

# inputs that only the measurement and capture functions use
MEAS_INPUTS = (
    "adc_xi", "adc_xq", "adc_yi", "adc_yq", "sy_corr_valid", "dm_tok", "fo_freq",
    "cfg_mon_meas", "cfg_mon_cap_ctrl", "cfg_mon_cap_cmd",
    "mo_win_we", "mo_win_addr", "mo_win_wdata",
)
# outputs read back as inputs of the capture triggers
TRIGGER_OUTPUTS = ("mo_los", "mo_watchdog", "mo_lol")

# streams of the measurement and capture registers, decoded from mo_regs
REG_STREAMS = {
    "snr": ("snr_x", "snr_y", "evm", "mse_x", "mse_y", "blocks", "snr_drops"),
    "ber": ("ber_x", "ber_y", "ber_bits", "windows", "ber_drops"),
    "freq": ("coarse", "fine"),
    "cap_state": ("state",),
    "cap_source": ("source",),
    "cap_missed": ("missed",),
    "cap_cause": ("cause",),
    "cap_k": ("k",),
    "cap_frame": ("sf", "beat"),
}


def isqrt(value):
    return math.isqrt(int(value))


def pilot_error(data, ref, pol, level):
    """Exact error power of lane 0 of one polarization against its corner reference."""
    ref_i = -level if ref & 1 else level
    ref_q = -level if (ref >> 1) & 1 else level
    error_i = int(data[2 * pol, 0]) - ref_i
    error_q = int(data[2 * pol + 1, 0]) - ref_q
    return error_i * error_i + error_q * error_q


def training_errors(data, ref, pol, p, fmt):
    """Bit errors of the P training symbols of one polarization, as zm_demap would decide them."""
    errors = 0
    for lane in range(p):
        for part in range(2):
            y = int(data[2 * pol + part, lane])
            r = (ref >> (2 * lane + part)) & 1
            errors += int((y < 0) != bool(r))
            if fmt == frame.FMT_16QAM:
                errors += int(-LEVEL_LIMIT < y < LEVEL_LIMIT)
    return errors


def snr_results(total, shift):
    """M, SNR (16.8) and EVM (0.16) of a window's error sum, as published."""
    mean = (int(total) * 257) >> (16 + shift)
    snr = SNR_MAX if mean == 0 else min((1 << 28) // mean, SNR_MAX)
    evm = min(isqrt(mean << 12), EVM_MAX)
    return mean, snr, evm


def term_latency(p):
    """Clocks from a pilot beat at the unit input to its EVM term."""
    return 5 + (fxp.clog2(p) + 1) // 2


def dead_sums(rec):
    """Power of the checked lanes and the saturation flag of one ADC beat."""
    power = []
    saturated = False
    for pol in range(2):
        parts = np.concatenate([fxp.unpack(rec[f"adc_{bus}"], DEAD_LANES, fxp.ADC_W)
                                for bus in frame.BUS_NAMES[2 * pol:2 * pol + 2]]).astype(np.int64)
        power.append(int(np.sum(parts * parts)))
        saturated |= int(np.isin(parts, ADC_RAILS).sum()) >= DEAD_LANES
    return power, saturated


def raw_entries(rec, p):
    """Capture entries of a raw ADC beat: bits 7:0 XI, 15:8 XQ, 23:16 YI, 31:24 YQ."""
    entries = np.zeros(2 * p, dtype=np.int64)
    for k, bus in enumerate(frame.BUS_NAMES):
        lane = fxp.unpack(rec[f"adc_{bus}"], 2 * p, fxp.ADC_W, signed=False)
        entries |= lane << (8 * k)
    return entries


def symbol_entries(data, p):
    """Capture entries of a cpr output beat: X lanes then Y lanes, I in 15:0 and Q in 31:16."""
    entries = np.zeros(2 * p, dtype=np.int64)
    for pol in range(2):
        i_part = fxp.uwrap(data[2 * pol], 16)
        q_part = fxp.uwrap(data[2 * pol + 1], 16)
        entries[pol * p:(pol + 1) * p] = i_part | (q_part << 16)
    return entries


class Window:
    """One measurement window of 2^s superframes, opened and closed on sof beats."""

    def __init__(self):
        self.open = False
        self.frames = 0
        self.shift = 0
        self.sums = None

    def sof(self, shift, empty):
        """Advance on a sof beat; return the sums and shift of a window that closes here."""
        closed = None
        if self.open and self.frames == 1 << self.shift:
            closed = (self.sums, self.shift)
            self.open = False
        elif self.open:
            self.frames += 1
        if not self.open:
            self.open = True
            self.frames = 1
            self.shift = shift
            self.sums = dict(empty)
        return closed

    def discard(self):
        self.open = False


class MonModel(UnitModel):
    NAME = "mon"
    INPUTS = (
        "adc_valid", "ig_stat_valid", "ig_power_x", "ig_power_y", "ig_clip_x", "ig_clip_y",
        "sy_frame_miss", "sy_frame_ok", "cp_valid", "cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag",
        "cp_uncorrectable", "cm_pend_format", "cfg_mon_los", "cfg_mon_watchdog", "cfg_mon_lol",
        "seq_state", "seq_clear", "mo_win_req",
    )
    OUTPUTS = {
        "los": ("~mo_los", ("mo_los",)),
        "watchdog": ("~mo_watchdog", ("mo_watchdog",)),
        "lol": ("~mo_lol", ("mo_lol",)),
        "window": ("mo_win_ack", ("mo_win_rdata", "mo_win_err")),
    }
    # The register streams are decoded from mo_regs by check() below. Their
    # strobe names are no zm_top signal, so the generic boundary check skips them.
    OUTPUTS.update({stream: (f"~mo_regs:{stream}", ()) for stream in REG_STREAMS})

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.rows = CAP_ENTRIES // (2 * p)
        self.reset()

    def signals(self):
        """The boundary signals, plus the measurement and capture ports."""
        names = [name for name in super().signals() if ":" not in name]
        return list(dict.fromkeys(names + list(MEAS_INPUTS) + ["mo_regs", "mo_status"]))

    def reset(self):
        self.time = 0
        self.commit = CommitStage({"format": frame.FMT_QPSK})
        self.los_low = 0
        self.los_clip = 0
        self.los_dead = 0
        self.dead_run = 0
        self.dead_stages = []
        self.dead_class = None
        self.idle = 0
        self.watchdog = 0
        self.shown = {}
        self.lol = 0
        self.evm_valid = 0
        self.terms = []
        self.evm_shift = 0
        self.evm_thresh = 0
        self.status = 0
        self.doubt_q = 0
        self.clear_lol()
        for name in ("los", "watchdog", "lol"):
            self.show(name, 0, 0)

        # measurements
        self.snr = Window()
        self.ber = Window()
        self.counts = {"blocks": 0, "snr_drops": 0, "windows": 0, "ber_drops": 0}
        self.published = {"snr_x": 0, "snr_y": 0, "evm": 0, "mse_x": 0, "mse_y": 0,
                          "ber_x": 0, "ber_y": 0, "ber_bits": 0}
        self.coarse = 0
        self.coarse_due = []
        self.reg_shown = {}
        self.reg_show("snr", self.snr_event(), None)
        self.reg_show("ber", self.ber_event(), None)
        self.reg_show("freq", {"coarse": 0, "fine": 0}, None)

        # capture
        self.state = IDLE
        self.source = 0
        self.missed = 0
        self.cause = 0
        self.k = 0
        self.frame = (0, 0)
        self.enables = 0
        self.ctrl = 0
        self.pending = False
        self.before = []
        self.record = []
        self.post_left = 0
        self.previous = {name: 0 for name in TRIGGER_OUTPUTS}
        self.window_busy = -1
        for stream, value in (("cap_state", {"state": IDLE}), ("cap_source", {"source": 0}),
                              ("cap_missed", {"missed": 0}), ("cap_cause", {"cause": 0}),
                              ("cap_k", {"k": 0}), ("cap_frame", {"sf": 0, "beat": 0})):
            self.reg_show(stream, value, None)

    def clear_lol(self):
        self.misses = 0
        self.cause_miss = 0
        self.cause_evm = 0
        self.cause_slip = 0
        self.evm_seen = 0
        self.block = [0, 0]
        self.count = 0
        self.check = 0
        self.trn_wait = 0
        self.held_slip = 0
        self.held_evm = None

    def show(self, name, value, t, exact=False):
        if self.shown.get(name) != value:
            self.shown[name] = value
            event = {name: value}
            if exact:
                event["clock"] = t
            self.emit(name, event)

    def reg_show(self, stream, value, clock, latest=None):
        """Emit a register stream event when its value changes.

        clock is the exact clock at which the new value is seen, or the
        earliest one when latest is given. ANY_CLOCK emits the value alone,
        for fields whose clock the specification leaves open, and None only
        records the value.
        """
        if self.reg_shown.get(stream) == value:
            return
        self.reg_shown[stream] = dict(value)
        if clock is None:
            return
        event = dict(value)
        if latest is not None:
            event["_earliest"] = clock
            event["_latest"] = latest
        elif clock != ANY_CLOCK:
            event["clock"] = clock
        self.emit(stream, event)

    # loss of signal and loss of lock

    def dead_input(self, rec):
        """Advance the dead input check by one clock."""
        if self.dead_class is not None:
            self.dead_run = min(self.dead_run + 1, DEAD_BEATS) if self.dead_class else 0
            self.los_dead = int(self.dead_run == DEAD_BEATS)
            self.dead_class = None
        if self.dead_stages and self.dead_stages[0][0] == self.time:
            _, power, saturated = self.dead_stages.pop(0)
            limit = fxp.field(rec["cfg_mon_los"], 0, 16)
            self.dead_class = int(saturated or min(power) < limit)
        if rec["adc_valid"]:
            power, saturated = dead_sums(rec)
            self.dead_stages.append((self.time + DEAD_CLASS_CLOCKS, power, saturated))

    def doubt(self, lol):
        return bool(self.check or (fxp.field(lol, 0, 4) != 0 and self.misses != 0))

    def loss_of_lock(self, rec, tag):
        """Advance the frame check, the held results and the loss-of-lock causes by one clock."""
        t = self.time
        lol = rec["cfg_mon_lol"]
        clear = bool(rec["seq_clear"]) or rec["seq_state"] not in LOL_STATES
        lol_state = rec["seq_state"] in LOL_STATES
        miss_max = fxp.field(lol, 0, 4)
        evm_max = fxp.field(lol, 8, 8)
        doubt = self.doubt(lol)

        # the EVM term of a pilot that arrives in this clock
        term = None
        if self.terms and self.terms[0][0] == t:
            term = self.terms.pop(0)[1]
        # a block that already holds the length, which was lowered, is dropped
        if term is not None and self.count >= 1 << self.evm_shift:
            self.block = [0, 0]
            self.count = 0
        block_end = over = False
        if term is not None and lol_state and self.count + 1 == 1 << self.evm_shift:
            block_end = True
            means = [(self.block[pol] + term[pol]) >> self.evm_shift for pol in range(2)]
            over = evm_max != 0 and max(means) > self.evm_thresh

        # next state, from the registers of this clock
        self.lol = int(self.cause_miss or self.cause_evm or self.cause_slip)
        self.evm_valid = self.evm_seen
        uncorrectable = bool(rec["cp_uncorrectable"])
        if clear or block_end:
            self.block = [0, 0]
            self.count = 0
        elif term is not None:
            self.block = [self.block[pol] + term[pol] for pol in range(2)]
            self.count += 1
        if clear:
            self.cause_miss = self.cause_evm = self.cause_slip = self.evm_seen = 0
            self.held_slip = 0
            self.held_evm = None
            self.misses = 0
            self.check = 0
            self.trn_wait = 0
        else:
            self.cause_miss = int(miss_max != 0 and self.misses >= miss_max)
            if not doubt and block_end:
                self.cause_evm = int(over)
                self.evm_seen = 1
            elif not doubt and self.held_evm is not None:
                self.cause_evm = self.held_evm
                self.evm_seen = 1
            if not doubt and (uncorrectable or self.held_slip):
                self.cause_slip = 1
            if doubt:
                self.held_slip |= int(uncorrectable)
                if block_end:
                    self.held_evm = int(over)
            else:
                self.held_slip = 0
                self.held_evm = None
            if rec["sy_frame_miss"]:
                self.misses = min(self.misses + 1, 15)
            elif rec["sy_frame_ok"]:
                self.misses = 0
            trn_beat = tag is not None and tag.trn
            result = rec["sy_frame_ok"] or rec["sy_frame_miss"] or (not trn_beat and self.trn_wait == 1)
            wait = CHECK_WAIT if trn_beat else max(self.trn_wait - 1, 0)
            if trn_beat and tag.sof:
                self.check = 1
            elif result:
                self.check = 0
            self.trn_wait = wait
        self.evm_shift = min(fxp.field(lol, 16, 4), DD_EVM_SHIFT_MAX if rec["seq_state"] == DD else EVM_SHIFT_MAX)
        self.evm_thresh = 16 * evm_max * evm_max

    def pilot_term(self, rec, beat, tag, fmt):
        """Queue the EVM term of a pilot beat that arrives in DD or LOCKED for the clock in which the unit forms it."""
        if tag.plt and rec["seq_state"] in LOL_STATES:
            terms = [reference_term(beat.data, tag, pol, self.p, fmt) for pol in range(2)]
            self.terms.append((self.time + term_latency(self.p), terms))

    # measurements

    def snr_event(self):
        values = {name: self.published[name] for name in ("snr_x", "snr_y", "evm", "mse_x", "mse_y")}
        values.update(blocks=self.counts["blocks"], snr_drops=self.counts["snr_drops"])
        return values

    def ber_event(self):
        values = {name: self.published[name] for name in ("ber_x", "ber_y", "ber_bits")}
        values.update(windows=self.counts["windows"], ber_drops=self.counts["ber_drops"])
        return values

    def close_snr(self, closed, t):
        sums, shift = closed
        if sums["pilots"] == PILOTS_PER_FRAME << shift:
            results = [snr_results(sums[pol], shift) for pol in ("x", "y")]
            self.published.update(
                mse_x=results[0][0], mse_y=results[1][0], snr_x=results[0][1], snr_y=results[1][1],
                evm=results[0][2] | (results[1][2] << 16))
            self.counts["blocks"] = (self.counts["blocks"] + 1) & 0xFF
        else:
            self.counts["snr_drops"] = (self.counts["snr_drops"] + 1) & 0xFF
        self.reg_show("snr", self.snr_event(), t + 1, t + PUBLISH_CLOCKS)

    def close_ber(self, closed, t):
        sums, shift = closed
        if sums["symbols"] == fxp.TRN_LEN << shift:
            self.published.update(ber_x=sums["x"], ber_y=sums["y"], ber_bits=sums["bits"])
            self.counts["windows"] = (self.counts["windows"] + 1) & 0xFF
        else:
            self.counts["ber_drops"] = (self.counts["ber_drops"] + 1) & 0xFF
        self.reg_show("ber", self.ber_event(), t + 1, t + PUBLISH_CLOCKS)

    def measure(self, rec, beat, tag, fmt, t):
        meas = rec.get("cfg_mon_meas", 0) or 0
        if tag.sof:
            closed = self.snr.sof(fxp.field(meas, 0, 4), {"x": 0, "y": 0, "pilots": 0})
            if closed is not None:
                self.close_snr(closed, t)
            closed = self.ber.sof(fxp.field(meas, 8, 4), {"x": 0, "y": 0, "bits": 0, "symbols": 0})
            if closed is not None:
                self.close_ber(closed, t)
        level = frame.corner_level(fmt)
        if self.snr.open and tag.plt:
            self.snr.sums["x"] += pilot_error(beat.data, tag.ref_x, 0, level)
            self.snr.sums["y"] += pilot_error(beat.data, tag.ref_y, 1, level)
            self.snr.sums["pilots"] += 1
        if self.ber.open and tag.trn:
            self.ber.sums["x"] += training_errors(beat.data, tag.ref_x, 0, self.p, fmt)
            self.ber.sums["y"] += training_errors(beat.data, tag.ref_y, 1, self.p, fmt)
            self.ber.sums["bits"] += self.p * (4 if fmt == frame.FMT_16QAM else 2)
            self.ber.sums["symbols"] += self.p

    def frequency(self, rec, t):
        freq = fxp.field(rec.get("fo_freq", 0) or 0, 0, FREQ_W)
        if rec.get("sy_corr_valid"):
            self.coarse_due.append(t + COARSE_DELAY)
        if t in self.coarse_due:
            self.coarse = freq
            self.coarse_due = [c for c in self.coarse_due if c != t]
        if rec["seq_clear"]:
            self.coarse = 0
        fine = (freq - self.coarse) & ((1 << FREQ_W) - 1)
        self.reg_show("freq", {"coarse": fxp.sfield(self.coarse, 0, FREQ_W), "fine": fxp.sfield(fine, 0, FREQ_W)},
                      t + 1)

    # capture

    def source_beat(self, rec, beat):
        """Entries of the beat presented to the capture in this clock, or None."""
        if self.source == 0:
            return raw_entries(rec, self.p) if rec["adc_valid"] else None
        return symbol_entries(beat.data, self.p) if beat is not None else None

    def events(self, rec, tag):
        """Cause codes of the trigger events in this clock."""
        causes = []
        if (rec.get("cfg_mon_cap_cmd", 0) or 0) & CMD_TRIGGER:
            causes.append(TRIG_HOST)
        rises = {name: int(rec.get(name, 0)) and not self.previous[name] for name in TRIGGER_OUTPUTS}
        signal = int(rec.get("mo_los", 0)) or int(rec.get("mo_watchdog", 0))
        signal_before = self.previous["mo_los"] or self.previous["mo_watchdog"]
        if self.enables >> EN_LOL & 1 and rises["mo_lol"]:
            causes.append(TRIG_LOL)
        slip = (tag is not None and tag.slip) or rec["cp_uncorrectable"]
        if self.enables >> EN_SLIP & 1 and slip:
            causes.append(TRIG_SLIP)
        if self.enables >> EN_LOS & 1 and signal and not signal_before:
            causes.append(TRIG_LOS)
        if self.enables >> EN_COMMIT & 1 and rec.get("dm_tok"):
            causes.append(TRIG_COMMIT)
        return causes

    def capture(self, rec, beat, tag, t):
        cmd = rec.get("cfg_mon_cap_cmd", 0) or 0
        state = self.state
        pending = self.pending

        # write the beat of this clock
        entries = self.source_beat(rec, beat) if state in (ARMED, POST) else None
        if entries is not None and not cmd & (CMD_ARM | CMD_ABORT):
            if state == ARMED and pending:
                pre = min(fxp.field(self.ctrl, 16, 9), self.rows - 1)
                self.k = min(pre, len(self.before))
                self.record = self.before[len(self.before) - self.k:] + [entries]
                self.before = []
                self.pending = False
                self.post_left = self.rows - self.k - 1
                if self.source == 1:
                    self.frame = (tag.sf, tag.beat)
                self.state = POST
                self.reg_show("cap_k", {"k": self.k}, ANY_CLOCK)
                self.reg_show("cap_frame", {"sf": self.frame[0], "beat": self.frame[1]}, ANY_CLOCK)
                self.reg_show("cap_state", {"state": POST}, t + 1)
                # A trigger beat that completes the record (K = R - 1) can take the
                # state straight to DONE, which is then seen in the next clock.
                if self.post_left == 0:
                    self.expect["cap_state"][-1]["_optional"] = True
            elif state == ARMED:
                self.before.append(entries)
                if len(self.before) > self.rows:
                    self.before.pop(0)
            else:
                self.record.append(entries)
                self.post_left -= 1
            if self.state == POST and self.post_left == 0:
                self.state = DONE
                self.reg_show("cap_state", {"state": DONE}, t + 1, t + DONE_CLOCKS)

        # commands and trigger events
        if cmd & CMD_ABORT:
            self.state = IDLE
            self.pending = False
            self.record = []
            self.before = []
            self.reg_show("cap_state", {"state": IDLE}, t + 1)
        elif cmd & CMD_ARM:
            self.ctrl = rec.get("cfg_mon_cap_ctrl", 0) or 0
            self.source = self.ctrl & 1
            self.enables = self.ctrl
            self.state = ARMED
            self.pending = bool(cmd & CMD_TRIGGER)
            self.missed = 0
            self.cause = TRIG_HOST if self.pending else 0
            self.k = 0
            self.frame = (0, 0)
            self.before = []
            self.record = []
            self.reg_show("cap_state", {"state": ARMED}, t + 1)
            self.reg_show("cap_source", {"source": self.source}, t + 1)
            self.reg_show("cap_missed", {"missed": 0}, t + 1)
            self.reg_show("cap_cause", {"cause": self.cause}, t + 1)
            self.reg_show("cap_k", {"k": 0}, ANY_CLOCK)
            self.reg_show("cap_frame", {"sf": 0, "beat": 0}, ANY_CLOCK)
        elif state in (ARMED, POST):
            causes = self.events(rec, tag)
            if causes and state == ARMED and not pending:
                self.pending = True
                self.cause = min(causes)
                self.reg_show("cap_cause", {"cause": self.cause}, t + 1)
            elif causes:
                self.missed = 1
                self.reg_show("cap_missed", {"missed": 1}, t + 1)
        for name in TRIGGER_OUTPUTS:
            self.previous[name] = int(rec.get(name, 0))

    def window(self, rec, t):
        if not rec["mo_win_req"] or t <= self.window_busy:
            return
        self.window_busy = t + WINDOW_CLOCKS
        write = rec.get("mo_win_we", 0)
        index = rec.get("mo_win_addr", 0) or 0
        if write or self.state != DONE:
            self.emit("window", {"clock": t + WINDOW_CLOCKS, "rdata": 0, "err": 1})
            return
        row, entry = divmod(index, 2 * self.p)
        self.emit("window", {"clock": t + WINDOW_CLOCKS, "rdata": int(self.record[row][entry]), "err": 0})

    def record_words(self):
        """The record as the capture window reads it, oldest entry first."""
        return np.concatenate(self.record) if self.record else np.zeros(0, dtype=np.int64)

    def clock(self, rec):
        t = self.time
        los = rec["cfg_mon_los"]
        lol = rec["cfg_mon_lol"]

        # outputs and status of this clock
        los_out = int(self.los_low or self.los_clip or self.los_dead)
        self.show("los", los_out, t)
        self.show("lol", self.lol, t)
        clocks = fxp.field(rec["cfg_mon_watchdog"], 0, 24)
        self.watchdog = int(clocks != 0 and self.idle >= clocks)
        self.show("watchdog", self.watchdog, t, exact=True)
        self.status = (los_out << ST_LOS | self.los_low << ST_LOS_LOW | self.los_clip << ST_LOS_CLIP
                       | self.watchdog << ST_WATCHDOG | self.lol << ST_LOL | self.cause_miss << ST_LOL_MISS
                       | self.cause_evm << ST_LOL_EVM | self.cause_slip << ST_LOL_SLIP
                       | self.misses << ST_MISSES | self.los_dead << ST_LOS_DEAD
                       | self.doubt_q << ST_LOL_HOLD | self.evm_valid << ST_EVM_VALID)
        self.doubt_q = int(self.doubt(lol))

        # loss of signal from the ingress statistics
        if rec["ig_stat_valid"]:
            low_limit = fxp.field(los, 0, 16)
            clip_limit = fxp.field(los, 16, 16)
            self.los_low = int(min(fxp.field(rec["ig_power_x"], 8, 16), fxp.field(rec["ig_power_y"], 8, 16)) < low_limit)
            self.los_clip = int(max(rec["ig_clip_x"], rec["ig_clip_y"]) > clip_limit)
        self.dead_input(rec)

        # watchdog count
        self.idle = 0 if rec["adc_valid"] else min(self.idle + 1, WATCHDOG_MAX)

        # measurements on the cpr output, each beat in its own format
        if rec["seq_clear"]:
            self.snr.discard()
            self.ber.discard()
        beat = tag = None
        if rec["cp_valid"]:
            beat = self.symbol_beat(rec, "cp", "cp_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            fmt = self.commit.beat(tag.token, {"format": rec["cm_pend_format"]})["format"]
            self.pilot_term(rec, beat, tag, fmt)
            self.measure(rec, beat, tag, fmt, t)
        self.loss_of_lock(rec, tag)
        self.frequency(rec, t)

        # capture window, then the capture itself
        self.window(rec, t)
        self.capture(rec, beat, tag, t)
        self.time += 1

    def observe(self, stream, rec):
        if stream == "window":
            return {"clock": rec["_clock"], "rdata": rec["mo_win_rdata"], "err": rec["mo_win_err"]}
        if stream in REG_STREAMS:
            return dict(decode_regs(rec["mo_regs"])[stream])
        event = {stream: rec[f"mo_{stream}"]}
        if stream == "watchdog":
            event["clock"] = rec["_clock"]
        return event


def decode_regs(word):
    """Register stream values of one mo_regs word."""
    regs = [fxp.field(word, 32 * k, 32) for k in range(len(RO_NAMES))]
    value = dict(zip(RO_NAMES, regs))
    status = value["meas_status"]
    cap = value["cap_status"]
    return {
        "snr": {"snr_x": value["snr_x"], "snr_y": value["snr_y"], "evm": value["evm"], "mse_x": value["mse_x"],
                "mse_y": value["mse_y"], "blocks": status & 0xFF, "snr_drops": (status >> 8) & 0xFF},
        "ber": {"ber_x": value["ber_x"], "ber_y": value["ber_y"], "ber_bits": value["ber_bits"],
                "windows": (status >> 16) & 0xFF, "ber_drops": status >> 24},
        "freq": {"coarse": fxp.sfield(value["freq_coarse"], 0, 32), "fine": fxp.sfield(value["freq_fine"], 0, 32)},
        "cap_state": {"state": cap & 3},
        "cap_source": {"source": (cap >> 2) & 1},
        "cap_missed": {"missed": (cap >> 3) & 1},
        "cap_cause": {"cause": (cap >> 4) & 7},
        "cap_k": {"k": (cap >> 16) & 0x1FF},
        "cap_frame": {"sf": value["cap_frame"] & 0xFFFF, "beat": (value["cap_frame"] >> 16) & 0xFFF},
    }


def _seen_events(model, rec, previous, seen):
    """Append the output events that the probed record shows in this clock."""
    clock = rec["_clock"]
    for stream in ("los", "watchdog", "lol"):
        value = rec[f"mo_{stream}"]
        if previous.get(stream) != value:
            previous[stream] = value
            seen[stream].append({stream: value, "clock": clock})
    if rec["mo_win_ack"]:
        seen["window"].append({"clock": clock, "rdata": rec["mo_win_rdata"], "err": rec["mo_win_err"]})
    for stream, value in decode_regs(rec["mo_regs"]).items():
        if previous.get(stream) != value:
            previous[stream] = value
            seen[stream].append(dict(value, clock=clock))


def _differs(expected, seen):
    """First differing field of two events, or None; timing windows included."""
    for name, want in expected.items():
        if name == "_earliest" and seen["clock"] < want:
            return "clock", want, seen["clock"]
        if name == "_latest" and seen["clock"] > want:
            return "clock", want, seen["clock"]
        if not name.startswith("_") and int(seen.get(name, -1)) != int(want):
            return name, want, seen.get(name)
    return None


def check(records, p, ntaps=15, nphases=32, reset="rst_sync_n"):
    """Replay probed zm_mon records through the model and compare every output stream.

    Returns (first mismatch or None, events compared per stream, the model
    of the last reset segment). A record with the reset low ends a segment.
    Unlike the generic boundary check, every measurement and capture
    register is compared here, and a missing signal is an error.
    """
    from ..boundary import Mismatch

    if not records:
        raise KeyError("mon: no records")
    model = MonModel(p, ntaps, nphases)
    needed = list(model.INPUTS) + list(MEAS_INPUTS) + ["mo_regs", "mo_status", "mo_win_ack"]
    absent = [name for name in needed if name not in records[0]]
    if absent:
        raise KeyError(f"mon: probe lacks {', '.join(absent)}")
    summary = {stream: 0 for stream in model.expect}
    segments = []
    start = None
    for clock, rec in enumerate(records):
        low = not rec.get(reset, rec.get("rst_n", 1))
        if low and start is not None:
            segments.append((start, clock))
            start = None
        elif not low and start is None:
            start = clock
    if start is not None:
        segments.append((start, len(records)))
    for start, stop in segments:
        model = MonModel(p, ntaps, nphases)
        seen = {stream: [] for stream in model.expect}
        previous = {stream: dict(value) for stream, value in model.reg_shown.items()}
        for clock in range(start, stop):
            rec = dict(records[clock])
            rec["_clock"] = clock - start
            model.clock(rec)
            _seen_events(model, rec, previous, seen)
            capture = (rec["mo_status"] >> ST_CAPTURE) & 1
            done = int(decode_regs(rec["mo_regs"])["cap_state"]["state"] == DONE)
            if capture != done:
                return Mismatch("mon", "mo_status", 0, None, "CAPTURE", done, capture, clock), summary, model
            if rec["mo_status"] & STATUS_CHECKED != model.status:
                return (Mismatch("mon", "mo_status", 0, None, "status", hex(model.status),
                                 hex(rec["mo_status"] & STATUS_CHECKED), clock), summary, model)
        end = stop - start
        for stream, expected in model.expect.items():
            got = seen[stream]
            index = 0
            while index < min(len(expected), len(got)):
                result = _differs(expected[index], got[index])
                if result is not None and expected[index].get("_optional"):
                    expected.pop(index)
                    continue
                if result is not None:
                    field, want, have = result
                    return (Mismatch("mon", stream, index, None, field, want, have, start + got[index]["clock"]),
                            summary, model)
                index += 1
            if len(got) > len(expected):
                extra = got[len(expected)]
                return (Mismatch("mon", stream, len(expected), None, "count", len(expected), len(got),
                                 start + extra["clock"]), summary, model)
            for event in expected[len(got):]:
                due = event.get("clock", event.get("_latest", end))
                if due < end:
                    return Mismatch("mon", stream, len(got), None, "count", len(expected), len(got), start + due), \
                        summary, model
            summary[stream] += len(got)
    return None, summary, model
