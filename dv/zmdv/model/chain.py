"""The unit models strung together, ADC beats in and every unit's stream out.

The chain runs one model clock per chain clock and hands each unit's new
output beats to the next unit in the same clock, so it keeps the order and
content of every stream but not the latency between units. Control that
runs between units (alignment shift, coarse frequency, quadrants, tap
loads, tokens) goes to its consumer one chain clock later.
"""

import importlib

import numpy as np

from . import frame, fxp

STREAM_UNITS = ("ingress", "cdeq", "tr", "mimo", "sync", "foe", "cpr", "demap")
MODULES = {
    "ingress": ("ingress", "IngressModel"),
    "cdeq": ("cdeq", "CdeqModel"),
    "tr": ("tr", "TrModel"),
    "mimo": ("mimo", "MimoModel"),
    "adapt": ("adapt", "AdaptModel"),
    "sync": ("sync", "SyncModel"),
    "foe": ("foe", "FoeModel"),
    "cpr": ("cpr", "CprModel"),
    "demap": ("demap", "DemapModel"),
    "mon": ("mon", "MonModel"),
}
# input prefix of each stream unit
INPUT = {"ingress": "adc", "cdeq": "ig", "tr": "cd", "mimo": "tr", "sync": "mi", "foe": "sy", "cpr": "fo",
         "demap": "cp"}

RESET_CONFIG = {
    "cfg_ctrl": 0x0000_0001,
    "cfg_ing_skew": 0,
    "cfg_ing_dc": 0x0000_0102,
    "cfg_ing_gsop": 0x0000_2801,
    "cfg_ing_agc": 0x0200_0081,
    "cfg_tr_ctrl": 0x2010_3633,
    "cfg_tr_path": 0x0000_0074,
    "cfg_adapt_ctrl": 0x100F_0020,
    "cfg_sync_ctrl": 0x3003_0C00,
    "cfg_sync_seed_x": fxp.SEED_X,
    "cfg_sync_seed_y": fxp.SEED_Y,
    "cfg_foe_ctrl": 0x0020_4001,
    "cfg_cpr_ctrl": 0x1800_0208,
    "cfg_demap_ctrl": 0x0000_0608,
    "cfg_mon_los": 0x0040_0020,
    "cfg_mon_watchdog": 0x0000_1000,
    "cfg_mon_lol": 0x0006_3003,
    "seq_state": 8,
    "seq_clear": 0,
    "seq_reseed": 0,
    "cm_pend_format": 0,
    "cm_pend_cd_bank": 0,
    "cm_pend_mu": 0x6686,
    "cm_pend_tr_gain": 0x0E08,
    "cm_pend_foe_gain": 0x0C06,
    "cm_bank_lock": 0,
}

# registers whose reset differs in a build, by P
RESET_CONFIG_BY_P = {
    4: {"cfg_tr_path": 0x0000_00AC},
    16: {"cfg_tr_path": 0x0000_005C},
    64: {"cfg_tr_ctrl": 0x2010_3613, "cfg_tr_path": 0x0000_0054},
}


def reset_config(p):
    """Register and control inputs after reset in a build with P = p."""
    return dict(RESET_CONFIG, **RESET_CONFIG_BY_P.get(p, {}))


IDLE_WINDOWS = {f"{unit}_win_{name}": 0 for unit in ("cd", "ad", "mo") for name in ("req", "we", "addr", "wdata")}


def load_model(unit, p, ntaps, nphases):
    module, name = MODULES[unit]
    try:
        cls = getattr(importlib.import_module(f"{__package__}.{module}"), name)
    except ImportError as error:
        raise NotImplementedError(f"no model of zm_{unit}: {error}") from error
    return cls(p, ntaps, nphases)


def stream_fields(prefix, event, p, sample_domain):
    """Input signals of a unit from an upstream stream event."""
    data = np.stack([event[bus] for bus in frame.BUS_NAMES])
    fields = {f"{prefix}_valid": 1}
    fields.update({f"{prefix}_{bus}": fxp.pack(data[k], fxp.SW) for k, bus in enumerate(frame.BUS_NAMES)})
    if sample_domain:
        fields[f"{prefix}_sb"] = frame.sideband(event["token"], event["slip"], event["lane"])
    else:
        tag = frame.Tag(**{name: event[name] for name in frame.Tag().fields()})
        fields[f"{prefix}_tag"] = tag.encode(p)
    return fields


class Chain:
    """Stream models from `first` to `last`, with the control models that they need."""

    def __init__(self, p=8, ntaps=15, nphases=32, config=None, first="ingress", last="demap"):
        self.p, self.ntaps, self.nphases = p, ntaps, nphases
        self.config = reset_config(p)
        self.config["cm_pend_taps"] = ntaps
        self.config["cm_pend_nphase"] = nphases
        self.config.update(config or {})
        begin, end = STREAM_UNITS.index(first), STREAM_UNITS.index(last)
        self.units = list(STREAM_UNITS[begin: end + 1])
        self.models = {unit: load_model(unit, p, ntaps, nphases) for unit in self.units}
        if "mimo" in self.units:
            self.models["adapt"] = load_model("adapt", p, ntaps, nphases)
        # zm_mon also watches the ADC lanes, so it runs only in a chain from the ADC port
        if "cpr" in self.units and self.units[0] == "ingress":
            self.models["mon"] = load_model("mon", p, ntaps, nphases)
        self.taken = {unit: 0 for unit in self.models}
        self.control = {}
        self.outputs = {unit: [] for unit in self.models}
        self.clock_count = 0
        self.token_next = None

    def _new(self, unit, stream="stream"):
        events = self.models[unit].expect[stream]
        key = (unit, stream)
        start = self.taken.get(key, 0)
        self.taken[key] = len(events)
        return events[start:]

    def _record(self, unit, upstream):
        rec = dict(self.config)
        rec.update(IDLE_WINDOWS)
        rec.update(self.control)
        prefix = INPUT.get(unit)
        if prefix is not None:
            rec[f"{prefix}_valid"] = 0
        if upstream is not None:
            rec.update(upstream)
        for name in ("cm_tok", "cm_tok_lane", "sy_shift", "sy_shift_req", "sy_swap_req", "sy_quad_valid",
                     "sy_quad_x", "sy_quad_y", "sy_corr_valid", "sy_corr_re", "sy_corr_im", "cp_valid",
                     "cp_tag", "mi_shift"):
            rec.setdefault(name, 0)
        for bus in frame.BUS_NAMES:
            rec.setdefault(f"cp_{bus}", 0)
        rec["_clock"] = self.clock_count
        return rec

    def set(self, **config):
        """Change configuration inputs (registers, sequencer state, pending bank) from the next clock."""
        self.config.update(config)

    def step(self, adc=None, token=None):
        """One chain clock, None for a bubble.

        With ingress first, `adc` holds the rows xi, xq, yi, yq of 2P ADC
        samples. With a later first unit it is a stream event in that unit's
        input format (the rows as keys, and the sideband or tag fields).
        """
        control = {}
        upstream = None
        self.adc_fields = {"adc_valid": 0}
        self.adc_fields.update({f"adc_{bus}": 0 for bus in frame.BUS_NAMES})
        if self.units[0] == "ingress":
            # zm_ingress takes the token of a beat one clock after the beat
            upstream = {}
            if self.token_next is not None:
                upstream.update({"cm_tok": 1, "cm_tok_lane": self.token_next})
            self.token_next = token if adc is not None else None
        if adc is not None and self.units[0] == "ingress":
            upstream["adc_valid"] = 1
            upstream.update({f"adc_{bus}": fxp.pack(adc[k], fxp.ADC_W) for k, bus in enumerate(frame.BUS_NAMES)})
            self.adc_fields = {name: upstream[name] for name in ["adc_valid"] + [f"adc_{bus}" for bus in frame.BUS_NAMES]}
        new = {}
        for index, unit in enumerate(self.units):
            model = self.models[unit]
            if index == 0 and unit != "ingress" and adc is not None:
                upstream = stream_fields(INPUT[unit], adc, self.p, STREAM_UNITS.index(unit) <= 3)
            rec = self._record(unit, upstream)
            model.clock(rec)
            events = self._new(unit)
            new[unit] = events
            self.outputs[unit] += events
            upstream = None
            if events:
                nxt = STREAM_UNITS.index(unit) + 1
                if nxt < len(STREAM_UNITS) and STREAM_UNITS[nxt] in self.models:
                    following = STREAM_UNITS[nxt]
                    upstream = stream_fields(INPUT[following], events[-1], self.p, nxt <= 3)
                    if following == "sync":
                        upstream["mi_shift"] = events[-1]["shift"]
                    if len(events) > 1:
                        raise RuntimeError(f"chain: {unit} produced {len(events)} beats in one clock")
            if unit == "mimo":
                control.update(self._adapt_step(events))
            if unit == "sync":
                control.update(self._sync_control())
            if unit == "cpr":
                if "mon" in self.models:
                    self._mon_step(events)
                if events:
                    control.update(stream_fields("cp", events[-1], self.p, False))
        self.control = control
        self.clock_count += 1
        return new

    def _adapt_step(self, mimo_events):
        adapt = self.models["adapt"]
        rec = self._record("adapt", None)
        rec["mi_valid"] = int(bool(mimo_events))
        rec["mi_tag"] = frame.Tag(token=mimo_events[-1]["token"]).encode(self.p) if mimo_events else 0
        adapt.clock(rec)
        control = {}
        for stream, prefix in (("taps", "ad_taps"), ("trk", "ad_trk"), ("rot", "ad_rot")):
            for event in self._new("adapt", stream):
                control[f"{prefix}_load"] = 1
                control[f"{prefix}_re"] = fxp.pack(event[f"{stream}_re"], fxp.TAP_W)
                control[f"{prefix}_im"] = fxp.pack(event[f"{stream}_im"], fxp.TAP_W)
                if stream == "taps":
                    control["ad_taps_mark"] = event["mark"]
        return control

    def _sync_control(self):
        control = {}
        for event in self._new("sync", "shift"):
            control.update({"sy_shift_req": 1, "sy_shift": event["shift"]})
        for event in self._new("sync", "corr"):
            control.update({"sy_corr_valid": 1, "sy_corr_re": event["corr_re"], "sy_corr_im": event["corr_im"]})
        for event in self._new("sync", "quad"):
            control.update({"sy_quad_valid": 1, "sy_quad_x": event["quad_x"], "sy_quad_y": event["quad_y"]})
        for _ in self._new("sync", "swap"):
            control["sy_swap_req"] = 1
        for event in self._new("sync", "check"):
            control.update({"sy_frame_ok": event["ok"], "sy_frame_miss": event["miss"]})
        for event in self._new("sync", "yshift"):
            control.update({"sy_yshift_req": 1, "sy_yshift": event["yshift"]})
        return control

    def _mon_step(self, cpr_events):
        mon = self.models["mon"]
        rec = self._record("mon", None)
        rec.update(self.adc_fields)
        rec.update({"ig_stat_valid": 0, "ig_power_x": 0, "ig_power_y": 0, "ig_clip_x": 0,
                    "ig_clip_y": 0, "cp_uncorrectable": 0})
        rec.setdefault("sy_frame_ok", 0)
        rec.setdefault("sy_frame_miss", 0)
        if cpr_events:
            rec.update(stream_fields("cp", cpr_events[-1], self.p, False))
        else:
            rec["cp_valid"] = 0
            rec.update({f"cp_{bus}": 0 for bus in frame.BUS_NAMES})
            rec["cp_tag"] = 0
        mon.clock(rec)

    def run(self, beats, valid=None, tokens=None, drain=200):
        """Feed beats (rows xi, xq, yi, yq) with an optional valid pattern and token lanes by beat index."""
        tokens = tokens or {}
        count = 0
        pattern = iter(valid) if valid is not None else None
        while count < len(beats):
            if pattern is not None and not next(pattern, True):
                self.step(None)
                continue
            self.step(beats[count], tokens.get(count))
            count += 1
        for _ in range(drain):
            self.step(None)
        return self.outputs
