"""Unit-boundary checker: run each unit's model on its probed inputs.

A top-level test records the zm_top wires of the units it checks, one
record per clock, with `Probe`. `check` then replays a unit's inputs through
its transaction model and compares the model's events with the probed
outputs in order, so the first mismatch names the unit, the event (beat),
the lane and the field where the design first departs from the model.
"""

from dataclasses import dataclass

from . import recorder
from .model import adapt, cdeq, cpr, demap, foe, ingress, mimo, mon, sync, tr
from .model.base import compare_event
from .model.frame import Tag

MODELS = {
    "ingress": ingress.IngressModel,
    "cdeq": cdeq.CdeqModel,
    "tr": tr.TrModel,
    "mimo": mimo.MimoModel,
    "adapt": adapt.AdaptModel,
    "sync": sync.SyncModel,
    "foe": foe.FoeModel,
    "cpr": cpr.CprModel,
    "demap": demap.DemapModel,
    "mon": mon.MonModel,
}

# signals that not every build of zm_top has yet
OPTIONAL = {
    "ad_rot_re", "ad_rot_im", "ad_rot_load",
    "sy_yshift", "sy_yshift_req", "sy_yshift_dir",
    "mo_freq",
}

# wide payloads are read only in clocks where their qualifier is high
QUALIFIER = {}
for _prefix in ("adc", "ig", "cd", "tr", "mi", "sy", "fo", "cp"):
    for _bus in ("xi", "xq", "yi", "yq"):
        QUALIFIER[f"{_prefix}_{_bus}"] = f"{_prefix}_valid"
for _prefix in ("ig", "cd", "tr"):
    QUALIFIER[f"{_prefix}_sb"] = f"{_prefix}_valid"
for _prefix in ("mi", "sy", "fo", "cp"):
    QUALIFIER[f"{_prefix}_tag"] = f"{_prefix}_valid"
for _bus in ("xi", "xq", "yi", "yq"):
    QUALIFIER[f"mi_reg_{_bus}"] = "mi_reg_valid"
    QUALIFIER[f"cp_pre_{_bus}"] = "cp_pre_valid"
for _name in ("cp_pre_phase_x", "cp_pre_phase_y", "cp_pre_tag"):
    QUALIFIER[_name] = "cp_pre_valid"
QUALIFIER["fo_phase"] = "fo_valid"
for _set in ("taps", "trk", "rot"):
    QUALIFIER[f"ad_{_set}_re"] = f"ad_{_set}_load"
    QUALIFIER[f"ad_{_set}_im"] = f"ad_{_set}_load"
QUALIFIER["llr_data"] = "llr_valid"

RESET = "rst_sync_n"


@dataclass
class Mismatch:
    """First difference between a unit's model and its probed outputs."""

    unit: str
    stream: str
    beat: int
    lane: object
    field: str
    expected: object
    seen: object
    clock: int = -1

    def __str__(self):
        lane = "" if self.lane is None else f" lane {self.lane}"
        return (
            f"{self.unit}: {self.stream} event {self.beat}{lane} field {self.field}: "
            f"expected {self.expected}, seen {self.seen} (clock {self.clock})"
        )


def unit_signals(units, p=8, ntaps=15, nphases=32):
    """Every zm_top signal that the checks of the given units need."""
    names = [RESET]
    for unit in units:
        model = MODELS[unit](p, ntaps, nphases)
        for name in model.signals():
            names.append(name.lstrip("~") if isinstance(name, str) else name)
    flat = []
    for name in names:
        flat += list(name) if isinstance(name, tuple) else [name]
    return list(dict.fromkeys(flat))


class Probe:
    """Record zm_top signals once per clock, in the read-only phase after the rising edge.

    Where the build has the boundary recorder and it holds every net asked
    for, the records are read from its file when `records` is read, and
    no Python code runs on the clocks in between.
    """

    def __init__(self, dut, units, p=8, ntaps=15, nphases=32, vpi=False):
        self.dut = dut
        self.handles = {}
        self.missing = []
        for name in unit_signals(units, p, ntaps, nphases):
            handle = getattr(dut, name, None)
            if handle is None and name == RESET:
                handle = getattr(dut, "rst_n", None)
            if handle is None:
                self.missing.append(name)
            else:
                self.handles[name] = handle
        self.always = [n for n in self.handles if n not in QUALIFIER]
        self.qualified = [(n, QUALIFIER[n]) for n in self.handles if n in QUALIFIER]
        self._records = []
        self._task = None
        self._file = None
        layout = recorder.layout_of_run() if not vpi and recorder.present(dut) is not None else None
        if layout is not None and set(self.handles) <= set(layout["control"]).union(
                *[payload for _, payload in layout["groups"]]):
            self._file = _RecordReader(dut, layout, self.always, self.qualified)

    @property
    def records(self):
        if self._file is not None:
            self._file.read(self._records)
        return self._records

    @records.setter
    def records(self, value):
        self._records = value

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge

        clk = self.dut.clk
        # Read the simulator's bit strings directly: building a LogicArray for
        # each of some hundred signals every clock would dominate the run time.
        always = [(name, self.handles[name]._handle.get_signal_val_binstr) for name in self.always]
        qualified = [(name, self.handles[name]._handle.get_signal_val_binstr, qualifier)
                     for name, qualifier in self.qualified]
        edge = RisingEdge(clk)
        read_only = ReadOnly()
        while True:
            await edge
            await read_only
            rec = {name: int(read(), 2) for name, read in always}
            for name, read, qualifier in qualified:
                rec[name] = int(read(), 2) if rec.get(qualifier, 0) else 0
            self._records.append(rec)

    def start(self):
        import cocotb

        if self._file is not None:
            self._file.start()
            return self
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        # Leave the records in the file until a check asks for them, because
        # many cases never replay a unit and building the records is slow.
        if self._file is not None:
            self._file.stop()
        if self._task is not None:
            self._task.cancel()
            self._task = None


class _RecordReader:
    """Builds the per-clock records of one probe from the recorder's probe file."""

    def __init__(self, dut, layout, always, qualified):
        self.dut = dut
        control = layout["control"]
        self.control = recorder.Fields(control, recorder.widths(dut, control))
        sizes = [sum(recorder.widths(dut, control))]
        sizes += [sum(recorder.widths(dut, payload)) for _, payload in layout["groups"]]
        self.reader = recorder.Reader(recorder.PROBE_FILE, sizes)
        self.always = list(always)
        self.groups = {}
        wanted = dict(qualified)
        for index, (valid, payload) in enumerate(layout["groups"], 1):
            names = [n for n in payload if n in wanted]
            if names and valid in self.always:
                fields = recorder.Fields(payload, recorder.widths(dut, payload))
                self.groups[index] = (valid, names, fields)
        # a payload whose qualifier is not probed reads as zero
        self.zeros = {n: 0 for n in wanted}
        self.first = None
        self.next = None
        self.base = None
        self.end = None

    def start(self):
        recorder_instance = getattr(self.dut, recorder.INSTANCE)
        self.first = recorder.next_cycle(self.dut)
        self.next = self.first
        self.reader.open()
        recorder_instance.probe_on.value = 1

    def stop(self):
        self.end = recorder.cycle(self.dut)
        getattr(self.dut, recorder.INSTANCE).probe_on.value = 0

    def read(self, records):
        """Append the records of every clock that the file holds now, up to the stop."""
        if self.first is None:
            return
        now = recorder.cycle(self.dut) if self.end is None else self.end
        cycles, groups = self.reader.batches()

        # cut every net of a group out of all its new rows at once
        control_at = {}
        if 0 in groups:
            numbers, rows = groups[0]
            columns = self.control.columns(rows, self.always)
            values = list(zip(*(columns[name] for name in self.always)))
            control_at = {cycles[number]: row for number, row in zip(numbers, values)}
        payload_at = []
        for index, (valid, names, fields) in self.groups.items():
            if index not in groups:
                continue
            numbers, rows = groups[index]
            columns = fields.columns(rows, names)
            values = list(zip(*(columns[name] for name in names)))
            payload_at.append((names, {cycles[number]: row for number, row in zip(numbers, values)}))

        # build one record per clock, holding the unqualified nets until they change
        always = self.always
        zeros = self.zeros
        for cycle in range(self.next, now):
            row = control_at.get(cycle)
            if row is not None:
                self.base = dict(zip(always, row))
            if cycle < self.first:
                continue
            rec = dict(self.base)
            rec.update(zeros)
            for names, rows in payload_at:
                row = rows.get(cycle)
                if row is not None:
                    rec.update(zip(names, row))
            records.append(rec)
        self.next = max(self.next, now)


def _observe_edges(model, rec, previous, seen):
    for stream, (strobe, _) in model.OUTPUTS.items():
        if isinstance(strobe, tuple):
            fire = any(rec.get(name, 0) for name in strobe)
        elif strobe.startswith("~"):
            name = strobe[1:]
            if name not in rec:
                continue
            fire = previous.get(name) != rec[name]
            previous[name] = rec[name]
        else:
            fire = bool(rec.get(strobe, 0))
        if fire:
            event = model.observe(stream, rec)
            event["_clock"] = rec["_clock"]
            seen[stream].append(event)


def _matches(expected, seen):
    if expected.get("_skip"):
        return None
    options = [expected] + list(expected.get("_alt", []))
    first = None
    for option in options:
        result = compare_event({k: v for k, v in option.items() if not k.startswith("_")}, seen)
        if result is None:
            return None
        first = first or result
    return first


def _strobe_names(strobe):
    names = strobe if isinstance(strobe, tuple) else (strobe,)
    return [name.lstrip("~") for name in names]


def _compare_segment(unit, model, seen, start, available):
    """First mismatch of one reset segment, or None."""
    # Beats still inside the model count as in flight, which the allowance below covers.
    flush = getattr(model, "flush", None)
    if flush is not None:
        flush()
    for stream, expected in model.expect.items():
        if not all(name in available for name in _strobe_names(model.OUTPUTS[stream][0])):
            continue
        got = seen[stream]
        for index in range(min(len(expected), len(got))):
            result = _matches(expected[index], got[index])
            if result is not None:
                field, lane, want, have = result
                return Mismatch(unit, stream, index, lane, field, want, have, start + got[index]["_clock"])
        if len(got) > len(expected):
            extra = got[len(expected)]
            return Mismatch(unit, stream, len(expected), None, "count", len(expected), len(got),
                            start + extra["_clock"])
        allowance = getattr(model, "LATENCY", 0) + 2
        if len(expected) - len(got) > allowance:
            return Mismatch(unit, stream, len(got), None, "count", len(expected), len(got), -1)
    return None


def check(unit, records, p=8, ntaps=15, nphases=32, streams=None):
    """Replay one unit's probed inputs through its model.

    Returns (mismatch or None, summary dict of events compared per stream).
    A record with the synchronized reset low ends a segment, and the model
    restarts from reset when it is released.
    """
    if unit not in MODELS:
        raise KeyError(f"no model for unit {unit}")
    cls = MODELS[unit]
    model = cls(p, ntaps, nphases)
    needed = [n for n in model.INPUTS if n not in OPTIONAL]
    if records:
        absent = [n for n in needed if n not in records[0]]
        if absent:
            raise KeyError(f"{unit}: probe lacks {', '.join(absent)}")
    available = set(records[0]) if records else set()
    summary = {stream: 0 for stream in model.OUTPUTS}
    seen = {stream: [] for stream in model.OUTPUTS}
    previous = {}
    start = 0
    in_reset = False
    for clock, rec in enumerate(records):
        if not rec.get(RESET, 1):
            if not in_reset:
                mismatch = _compare_segment(unit, model, seen, start, available)
                if mismatch is not None:
                    return mismatch, summary
                for stream in seen:
                    summary[stream] += len(seen[stream])
            in_reset = True
            continue
        if in_reset:
            model = cls(p, ntaps, nphases)
            seen = {stream: [] for stream in model.OUTPUTS}
            previous = {}
            start = clock
            in_reset = False
        rec = dict(rec)
        rec["_clock"] = clock - start
        model.clock(rec)
        _observe_edges(model, rec, previous, seen)
    if not in_reset:
        mismatch = _compare_segment(unit, model, seen, start, available)
        if mismatch is not None:
            return mismatch, summary
        for stream in seen:
            summary[stream] += len(seen[stream])
    if streams is not None:
        summary = {s: summary[s] for s in streams}
    return None, summary


def check_all(records, units, p=8, ntaps=15, nphases=32, log=print):
    """Check every listed unit; return the mismatches found, logging each result."""
    failures = []
    for unit in units:
        mismatch, summary = check(unit, records, p, ntaps, nphases)
        counts = ", ".join(f"{stream} {count}" for stream, count in summary.items())
        if mismatch is None:
            log(f"boundary {unit}: match ({counts})")
        else:
            log(f"boundary {unit}: MISMATCH {mismatch}")
            failures.append(mismatch)
    return failures



def token_landings(records, p):
    """(clock, superframe, beat, moved) of every token beat at the sync tag output."""
    landings = []
    for clock, rec in enumerate(records):
        if rec.get("sy_valid") and rec.get("sy_tag", 0) & 1:
            tag = Tag.decode(rec["sy_tag"], p)
            landings.append((clock, tag.sf, tag.beat, tag.moved))
    return landings


def check_commit(records, p, target_sf):
    """A commit lands on beat 0 of its target superframe, on the aligned beat, exactly once."""
    landings = token_landings(records, p)
    if len(landings) != 1:
        return Mismatch("commit", "token", len(landings), None, "count", 1, len(landings))
    clock, sf, beat, moved = landings[0]
    for name, want, seen in (("sf", target_sf, sf), ("beat", 0, beat), ("moved", 0, moved)):
        if want != seen:
            return Mismatch("commit", "token", 0, None, name, want, seen, clock)
    return None
