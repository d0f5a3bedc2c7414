"""Drive a unit model with generated per-clock records."""

import numpy as np

from zmdv.model import frame, fxp


def bus_fields(prefix, data, width=fxp.SW):
    """Packed bus signals of one beat (rows xi, xq, yi, yq)."""
    return {f"{prefix}_{bus}": fxp.pack(data[k], width) for k, bus in enumerate(frame.BUS_NAMES)}


def run(model, records):
    """Clock every record through the model and return it."""
    for clock, rec in enumerate(records):
        rec = dict(rec)
        rec["_clock"] = clock
        model.clock(rec)
    flush = getattr(model, "flush", None)
    if flush is not None:
        flush()
    return model


def stream_data(events):
    """Rows xi, xq, yi, yq of a list of stream events, concatenated over beats."""
    return np.concatenate([np.stack([e[bus] for bus in frame.BUS_NAMES]) for e in events], axis=1)


def gaps(rng, count, probability=0.3):
    """Valid pattern with random bubbles."""
    return rng.random(count) >= probability
