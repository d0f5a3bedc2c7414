"""Coarse sync ratios of the trainings and data windows in probe records.

Run as `python3 -m zmdv.sync_margins P FILE...` from dv/, on records that a
top-level case wrote with ZM_PROBE_DUMP.
"""

import pickle
import sys

import numpy as np

from .model import frame, fxp, sync


def output_ratios(data, out):
    """mag(Q)/189 per pair of one output for every window, zero below the energy floor."""
    q = data[2 * out: 2 * out + 2] >> 4
    prev = np.concatenate([np.zeros((2, 1), dtype=np.int64), q[:, :-1]], axis=1)
    dr = (q[0] * prev[0] + q[1] * prev[1]) >> 6
    di = (q[1] * prev[0] - q[0] * prev[1]) >> 6
    index = np.arange(0, dr.size - 64)[:, None] + np.arange(1, fxp.TRN_LEN)[None, :]
    re, im = dr[index], di[index]
    loud = sync.mag(re, im).sum(axis=1) >= sync.A_MIN
    code_r, code_i = sync.codes(re, im)
    ratios = {}
    for seed, name in ((fxp.SEED_X, "X"), (fxp.SEED_Y, "Y")):
        rot_r, rot_i = sync.rotate_quarter(code_r, code_i, sync.reference_steps(seed)[1:][None, :])
        ratios[name] = np.where(loud, sync.mag(rot_r.sum(axis=1), rot_i.sum(axis=1)) / sync.CODE_NORM, 0.0)
    return ratios


def report(path, p):
    with open(path, "rb") as handle:
        records = pickle.load(handle)
    beats = [frame.Beat.from_bus(*(rec[f"mi_{bus}"] for bus in frame.BUS_NAMES), 0, p, fxp.SW).data
             for rec in records if rec.get("mi_valid")]
    if not beats:
        print(f"{path}: no zm_sync input in the records")
        return
    data = np.concatenate([np.asarray(beat) for beat in beats], axis=1)
    ratio = {}
    for out, name in ((0, "X"), (1, "Y")):
        for ref, values in output_ratios(data, out).items():
            ratio[name + ref] = values
    best = np.maximum.reduce(list(ratio.values()))
    # the best window of each superframe that reaches 0.6 is taken as its training
    training = np.zeros(best.size, dtype=bool)
    peaks = []
    for start in range(0, best.size, fxp.SF_LEN):
        k = start + int(np.argmax(best[start:start + fxp.SF_LEN]))
        if best[k] > 0.6:
            peaks.append(f"{best[k]:.2f} at {k}")
            training[max(0, k - 63):k + 64] = True
    data_max = ", ".join(f"{name} {values[~training].max():.2f}" for name, values in ratio.items())
    print(f"{path}: {data.shape[1] / fxp.SF_LEN:.1f} superframes, trainings {', '.join(peaks)}; data at most {data_max}")


if __name__ == "__main__":
    for name in sys.argv[2:]:
        report(name, int(sys.argv[1]))
