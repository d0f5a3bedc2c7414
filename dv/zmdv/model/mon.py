"""zm_mon model: loss of signal, watchdog, loss of lock and the capture window."""

from . import frame, fxp
from .base import UnitModel
from .commit import CommitStage
from .demap import reference_term

LOL_STATES = (7, 8)
WATCHDOG_MAX = (1 << 24) - 1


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

    def __init__(self, p, ntaps=15, nphases=32):
        super().__init__(p, ntaps, nphases)
        self.reset()

    def reset(self):
        self.time = 0
        self.commit = CommitStage({"format": frame.FMT_QPSK})
        self.los_low = 0
        self.los_clip = 0
        self.idle = 0
        self.ack_clock = None
        self.shown = {}
        self.los_due = None
        self.clear_lol()
        for name in ("los", "watchdog", "lol"):
            self.show(name, 0, 0)

    def clear_lol(self):
        self.misses = 0
        self.cause_miss = 0
        self.cause_evm = 0
        self.cause_slip = 0
        self.block = [0, 0]
        self.count = 0

    def show(self, name, value, t, exact=False):
        if self.shown.get(name) != value:
            self.shown[name] = value
            event = {name: value}
            if exact:
                event["clock"] = t
            self.emit(name, event)

    def evm(self, beat, tag, fmt, lol):
        if not (tag.trn or tag.plt):
            return
        for pol in range(2):
            self.block[pol] += reference_term(beat.data, tag, pol, self.p, fmt)
        self.count += 1
        shift = fxp.field(lol, 16, 4)
        if self.count < (1 << shift):
            return
        limit = 16 * fxp.field(lol, 8, 8) ** 2
        means = [total >> shift for total in self.block]
        self.cause_evm = int(fxp.field(lol, 8, 8) != 0 and max(means) > limit)
        self.block = [0, 0]
        self.count = 0

    def clock(self, rec):
        t = self.time
        los = rec["cfg_mon_los"]
        lol = rec["cfg_mon_lol"]

        # loss of signal, one clock after the strobe
        if self.los_due is not None:
            self.show("los", self.los_due, t)
            self.los_due = None
        if rec["ig_stat_valid"]:
            low_limit = fxp.field(los, 0, 16)
            clip_limit = fxp.field(los, 16, 16)
            self.los_low = int(min(fxp.field(rec["ig_power_x"], 8, 16), fxp.field(rec["ig_power_y"], 8, 16)) < low_limit)
            self.los_clip = int(max(rec["ig_clip_x"], rec["ig_clip_y"]) > clip_limit)
            self.los_due = self.los_low | self.los_clip

        # watchdog, visible in the clock after the count
        clocks = fxp.field(rec["cfg_mon_watchdog"], 0, 24)
        self.show("watchdog", int(clocks != 0 and self.idle >= clocks), t, exact=True)
        self.idle = 0 if rec["adc_valid"] else min(self.idle + 1, WATCHDOG_MAX)

        # loss of lock causes
        if rec["seq_clear"] or rec["seq_state"] not in LOL_STATES:
            self.clear_lol()
        else:
            if rec["sy_frame_miss"]:
                self.misses += 1
            if rec["sy_frame_ok"]:
                self.misses = 0
            miss_max = fxp.field(lol, 0, 4)
            self.cause_miss = int(miss_max != 0 and self.misses >= miss_max)
            if rec["cp_uncorrectable"]:
                self.cause_slip = 1
        if rec["cp_valid"]:
            beat = self.symbol_beat(rec, "cp", "cp_tag")
            tag = frame.Tag.decode(beat.side, self.p)
            fmt = self.commit.beat(tag.token, {"format": rec["cm_pend_format"]})["format"]
            if rec["seq_state"] in LOL_STATES and not rec["seq_clear"]:
                self.evm(beat, tag, fmt, lol)
        self.show("lol", self.cause_miss | self.cause_evm | self.cause_slip, t)

        # capture window, always refused
        if rec["mo_win_req"] and t != self.ack_clock and (self.ack_clock is None or t > self.ack_clock):
            self.ack_clock = t + 1
            self.emit("window", {"clock": t + 1, "rdata": 0, "err": 1})
        self.time += 1

    def observe(self, stream, rec):
        if stream == "window":
            return {"clock": rec["_clock"], "rdata": rec["mo_win_rdata"], "err": rec["mo_win_err"]}
        event = {stream: rec[f"mo_{stream}"]}
        if stream == "watchdog":
            event["clock"] = rec["_clock"]
        return event
