"""The unit-boundary checker finds the first mismatch and survives resets."""

import numpy as np
import pytest

from model_drive import bus_fields
from zmdv import boundary
from zmdv.model import cdeq, frame

P = 4


def cdeq_records(clocks, reset_at=None, seed=1):
    """Probe records of cdeq, with outputs placed at the stated latency by an emulated unit."""
    rng = np.random.default_rng(seed)
    latency = cdeq.CdeqModel(P).LATENCY
    inputs = []
    for clock in range(clocks):
        valid = int(rng.random() > 0.25)
        data = rng.integers(-900, 900, (4, 2 * P))
        rec = {"rst_sync_n": 1, "ig_valid": valid, "ig_sb": frame.sideband(lane=clock % 8), "cm_pend_cd_bank": 0,
               "cm_bank_lock": 0, "cd_win_req": 0, "cd_win_we": 0, "cd_win_addr": 0, "cd_win_wdata": 0,
               "cd_win_ack": 0, "cd_win_rdata": 0, "cd_win_err": 0, "cd_valid": 0, "cd_sb": 0}
        rec.update(bus_fields("ig", data))
        rec.update(bus_fields("cd", np.zeros((4, 2 * P), dtype=np.int64)))
        if reset_at is not None and reset_at <= clock < reset_at + 3:
            rec["rst_sync_n"] = 0
            rec["ig_valid"] = 0
        inputs.append(rec)

    # emulate the unit: every segment between resets restarts the model
    segments = []
    start = 0
    for clock, rec in enumerate(inputs + [{"rst_sync_n": 0}]):
        if not rec["rst_sync_n"]:
            if clock > start:
                segments.append((start, clock))
            start = clock + 1
    for first, end in segments:
        model = cdeq.CdeqModel(P)
        taken = []
        for clock in range(first, end):
            model.clock(dict(inputs[clock], _clock=clock - first))
            if inputs[clock]["ig_valid"]:
                taken.append(clock)
        model.flush()
        for event, clock in zip(model.expect["stream"], taken):
            out = clock + latency
            if out < end:
                inputs[out]["cd_valid"] = 1
                inputs[out]["cd_sb"] = frame.sideband(event["token"], event["slip"], event["lane"])
                inputs[out].update(bus_fields("cd", np.stack([event[b] for b in frame.BUS_NAMES])))
    return inputs


def test_clean_run_matches():
    records = cdeq_records(150)
    mismatch, summary = boundary.check("cdeq", records, P)
    print("summary:", summary)
    assert mismatch is None
    assert summary["stream"] > 60


def test_first_mismatch_is_named():
    records = cdeq_records(150)
    valid = [k for k, r in enumerate(records) if r["cd_valid"]]
    target = valid[20]
    records[target]["cd_yq"] ^= 1 << (12 * 5 + 3)
    records[valid[30]]["cd_xi"] ^= 1
    mismatch, _ = boundary.check("cdeq", records, P)
    print(mismatch)
    assert mismatch is not None
    assert (mismatch.unit, mismatch.stream, mismatch.beat, mismatch.lane, mismatch.field) == ("cdeq", "stream", 20, 5, "yq")
    assert mismatch.clock == target


def test_invented_beat_is_reported():
    records = cdeq_records(120)
    idle = [k for k, r in enumerate(records) if not r["cd_valid"] and k > 60]
    records[idle[0]]["cd_valid"] = 1
    mismatch, _ = boundary.check("cdeq", records, P)
    assert mismatch is not None and mismatch.field in ("count", "xi", "xq", "yi", "yq", "token", "lane")


def test_reset_in_mid_traffic():
    records = cdeq_records(200, reset_at=90)
    mismatch, summary = boundary.check("cdeq", records, P)
    print("summary with a reset:", summary)
    assert mismatch is None


def test_missing_signal_fails():
    records = cdeq_records(20)
    for rec in records:
        del rec["cm_bank_lock"]
    with pytest.raises(KeyError):
        boundary.check("cdeq", records, P)


def test_signal_lists_cover_every_unit():
    names = boundary.unit_signals(list(boundary.MODELS), 8)
    for required in ("adc_xi", "ig_sb", "cd_win_ack", "mi_tag", "sy_tag", "fo_tag", "cp_tag", "llr_data", "mo_lol"):
        assert required in names
