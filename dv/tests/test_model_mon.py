"""mon model: watchdog edges, loss of signal and loss-of-lock causes."""

import numpy as np

from model_drive import bus_fields, run
from zmdv.model import frame, mon

P = 8


def idle(**extra):
    rec = {"adc_valid": 1, "ig_stat_valid": 0, "ig_power_x": 0, "ig_power_y": 0, "ig_clip_x": 0, "ig_clip_y": 0,
           "sy_frame_miss": 0, "sy_frame_ok": 0, "cp_valid": 0, "cp_tag": 0, "cp_uncorrectable": 0,
           "cm_pend_format": 0, "cfg_mon_los": 0x0040_0010, "cfg_mon_watchdog": 5, "cfg_mon_lol": 0x0006_3003,
           "seq_state": 8, "seq_clear": 0, "mo_win_req": 0}
    rec.update(bus_fields("cp", np.zeros((4, P), dtype=np.int64)))
    rec.update(extra)
    return rec


def test_watchdog_edges():
    records = [idle() for _ in range(3)] + [idle(adc_valid=0) for _ in range(7)] + [idle() for _ in range(3)]
    model = run(mon.MonModel(P), records)
    edges = [(e["watchdog"], e.get("clock")) for e in model.expect["watchdog"]]
    print("watchdog edges:", edges)
    # five clocks without a beat (3 to 7) raise it in clock 8, the beat in clock 10 drops it in clock 11
    assert edges == [(0, None), (1, 8), (0, 11)]


def test_loss_of_signal():
    records = [idle(), idle(ig_stat_valid=1, ig_power_x=0x0000_0F00, ig_power_y=0x0001_0000), idle(), idle(),
               idle(ig_stat_valid=1, ig_power_x=0x0000_1000, ig_power_y=0x0000_1000, ig_clip_y=0x41), idle(),
               idle(ig_stat_valid=1, ig_power_x=0x0000_1000, ig_power_y=0x0000_1000, ig_clip_x=0x40), idle()]
    model = run(mon.MonModel(P), records)
    assert [e["los"] for e in model.expect["los"]] == [0, 1, 0]


def test_loss_of_lock_causes():
    records = [idle(sy_frame_miss=1), idle(), idle(sy_frame_miss=1), idle(sy_frame_ok=1), idle(sy_frame_miss=1),
               idle(sy_frame_miss=1), idle(sy_frame_miss=1), idle(seq_state=5), idle(cp_uncorrectable=1), idle()]
    model = run(mon.MonModel(P), records)
    assert [e["lol"] for e in model.expect["lol"]] == [0, 1, 0, 1]


def test_pilot_evm_block():
    records = []
    rng = np.random.default_rng(1)
    for beat in range(8, 8 + 8 * 70):
        tag = frame.frame_tag(P, 0, beat, 0x5D2C47, 0x1B6E93)
        data = rng.integers(-100, 100, (4, P))
        records.append(idle(cp_valid=1, cp_tag=tag.encode(P), cfg_mon_lol=0x0002_0203, **bus_fields("cp", data)))
    model = run(mon.MonModel(P), records)
    # errors of about 724 against an EVM limit of 2 x 4 LSB rms
    assert [e["lol"] for e in model.expect["lol"]] == [0, 1]
