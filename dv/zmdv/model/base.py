"""Common frame of the unit models."""

import numpy as np

from . import frame, fxp


class UnitModel:
    """A unit model driven one clock at a time by the signals at its ports.

    `clock(rec)` takes a dict of the unit's input signals in one clock (the
    names of zm_top, as Python ints) and appends what the unit must produce
    to `self.expect[stream]`. `observe(stream, rec)` decodes the same stream
    from probed output signals, so expected and seen events compare field
    by field. State that spans beats advances only on valid beats.
    """

    NAME = ""
    INPUTS = ()
    # stream name -> (strobe signal, payload signals)
    OUTPUTS = {}
    # clocks from an input beat to its output, for the in-flight allowance
    LATENCY = 0

    def __init__(self, p, ntaps=15, nphases=32):
        self.p = p
        self.ntaps = ntaps
        self.nphases = nphases
        self.time = 0
        self.expect = {name: [] for name in self.OUTPUTS}

    def signals(self):
        """Every zm_top signal that the model reads or compares."""
        names = list(self.INPUTS)
        for strobe, payload in self.OUTPUTS.values():
            names.append(strobe)
            names += list(payload)
        return list(dict.fromkeys(names))

    def emit(self, stream, event):
        self.expect[stream].append(event)

    def clock(self, rec):
        raise NotImplementedError

    def observe(self, stream, rec):
        raise NotImplementedError

    # helpers shared by the stream units
    def sample_beat(self, rec, prefix, side):
        count = 2 * self.p
        return frame.Beat.from_bus(
            *(rec[f"{prefix}_{bus}"] for bus in frame.BUS_NAMES), rec[side], count, fxp.SW
        )

    def symbol_beat(self, rec, prefix, side):
        return frame.Beat.from_bus(
            *(rec[f"{prefix}_{bus}"] for bus in frame.BUS_NAMES), rec[side], self.p, fxp.SW
        )

    def sample_event(self, beat):
        event = {bus: beat.data[k] for k, bus in enumerate(frame.BUS_NAMES)}
        event.update(frame.sb_fields(beat.side))
        return event

    def symbol_event(self, beat):
        event = {bus: beat.data[k] for k, bus in enumerate(frame.BUS_NAMES)}
        event.update(frame.Tag.decode(beat.side, self.p).fields())
        return event


def compare_event(expected, seen):
    """First differing (field, lane, expected, seen) of two events, or None."""
    for name, want in expected.items():
        if name not in seen:
            continue
        got = seen[name]
        if isinstance(want, np.ndarray) or isinstance(got, np.ndarray):
            want_a = np.asarray(want).reshape(-1)
            got_a = np.asarray(got).reshape(-1)
            if want_a.shape != got_a.shape:
                return name, None, want_a.size, got_a.size
            diff = np.nonzero(want_a != got_a)[0]
            if diff.size:
                lane = int(diff[0])
                return name, lane, int(want_a[lane]), int(got_a[lane])
        elif int(want) != int(got):
            return name, None, int(want), int(got)
    return None
