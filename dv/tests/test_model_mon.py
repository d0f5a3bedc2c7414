"""mon model: watchdog edges, loss of signal, dead input, loss-of-lock causes and their hold."""

import numpy as np

from model_drive import bus_fields, run
from zmdv.model import frame, mon

P = 8


# ADC samples of a live input, 20 LSB on every component
LIVE = np.full((4, 2 * P), 20, dtype=np.int64)


def adc_fields(samples):
    return bus_fields("adc", samples, width=8)


def idle(**extra):
    rec = {"adc_valid": 1, "ig_stat_valid": 0, "ig_power_x": 0, "ig_power_y": 0, "ig_clip_x": 0, "ig_clip_y": 0,
           "sy_frame_miss": 0, "sy_frame_ok": 0, "cp_valid": 0, "cp_tag": 0, "cp_uncorrectable": 0,
           "cm_pend_format": 0, "cfg_mon_los": 0x0040_0010, "cfg_mon_watchdog": 5, "cfg_mon_lol": 0x0006_3003,
           "seq_state": 8, "seq_clear": 0, "mo_win_req": 0}
    rec.update(bus_fields("cp", np.zeros((4, P), dtype=np.int64)))
    rec.update(adc_fields(LIVE))
    rec.update(extra)
    return rec


def statuses(records):
    """MON_STATUS of every clock, as the model expects it."""
    model = mon.MonModel(P)
    out = []
    for clock, rec in enumerate(records):
        rec = dict(rec, _clock=clock)
        model.clock(rec)
        out.append(model.status)
    return model, out


def bit(values, position):
    return [(value >> position) & 1 for value in values]


def rises(values):
    return [k for k in range(1, len(values)) if values[k] and not values[k - 1]]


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
               idle(sy_frame_miss=1), idle(sy_frame_miss=1), idle(), idle(), idle(seq_state=5),
               idle(cp_uncorrectable=1), idle(), idle()]
    model = run(mon.MonModel(P), records)
    assert [e["lol"] for e in model.expect["lol"]] == [0, 1, 0, 1]


def test_dead_input_zero():
    """Four zero beats raise LOS in the fifth clock after the fourth, and a live beat ends it."""
    zero = adc_fields(np.zeros((4, 2 * P), dtype=np.int64))
    records = [idle() for _ in range(4)] + [idle(**zero) for _ in range(6)] + [idle() for _ in range(10)]
    _, status = statuses(records)
    dead = bit(status, mon.ST_LOS_DEAD)
    print("LOS_DEAD by clock:", dead)
    # zero beats in clocks 4 to 9, the fourth in clock 7, the live beat in clock 10
    assert rises(dead) == [12]
    assert dead.index(1) == 12 and dead[15] == 0 and dead[14] == 1
    assert bit(status, mon.ST_LOS) == dead


def test_dead_input_saturated_and_gaps():
    """Half of the checked components at a rail is a dead beat; gaps do not break the run."""
    half = LIVE.copy()
    half[0, 0:2] = 127
    half[1, 0:2] = -128
    under = LIVE.copy()
    under[2, 0:3] = 127
    records = ([idle(**adc_fields(half)), idle(adc_valid=0)] * 4 + [idle(**adc_fields(under))] * 6
               + [idle(**adc_fields(half))] * 3 + [idle()] * 8)
    _, status = statuses(records)
    dead = bit(status, mon.ST_LOS_DEAD)
    print("LOS_DEAD by clock:", dead)
    # the fourth saturated beat is in clock 6; three rails of eight and three saturated beats are not enough
    assert rises(dead) == [11] and sum(dead) == 2


def test_dead_input_low_power():
    """A beat is dead when the power of the four checked samples is below PWR_MIN."""
    low = np.zeros((4, 2 * P), dtype=np.int64)
    low[0, 0] = 3
    low[1, 5] = 100
    enough = low.copy()
    enough[2, 3] = 1
    # X has 9 in the checked lanes (lane 5 is not checked) and Y has 0, then 1 against a limit of 1
    records = ([idle(cfg_mon_los=0x0040_0002, **adc_fields(low))] * 5
               + [idle(cfg_mon_los=0x0040_0001, **adc_fields(enough))] * 5 + [idle()] * 8)
    _, status = statuses(records)
    dead = bit(status, mon.ST_LOS_DEAD)
    print("LOS_DEAD by clock:", dead)
    assert rises(dead) == [8] and dead[9] == 1 and dead[10] == 0


def pilot_record(beat, data, **extra):
    tag = frame.frame_tag(P, 0, beat, 0x5D2C47, 0x1B6E93)
    return idle(cp_valid=1, cp_tag=tag.encode(P), **bus_fields("cp", data), **extra)


def test_slip_held_until_the_check_passes():
    """An uncorrectable slip during the training check waits for sy_frame_ok."""
    zero = np.zeros((4, P), dtype=np.int64)
    records = ([pilot_record(0, zero)] + [pilot_record(k, zero, cp_uncorrectable=int(k == 3)) for k in range(1, 8)]
               + [idle() for _ in range(6)] + [idle(sy_frame_ok=1)] + [idle() for _ in range(4)])
    _, status = statuses(records)
    hold = bit(status, mon.ST_LOL_HOLD)
    slip = bit(status, mon.ST_LOL_SLIP)
    print("LOL_HOLD:", hold)
    print("LOL_SLIP:", slip)
    assert hold[2:16] == [1] * 14 and hold[16] == 0
    assert rises(slip) == [16]
    assert rises(bit(status, mon.ST_LOL)) == [17]


def test_slip_dropped_on_frame_loss():
    """Slips after a miss wait, and MISS_MAX misses end the lock with LOL_MISS alone."""
    zero = np.zeros((4, P), dtype=np.int64)
    records = [pilot_record(0, zero), idle(), idle(sy_frame_miss=1)] + [idle(cp_uncorrectable=1)] * 3
    records += [idle(sy_frame_miss=1), idle(), idle(sy_frame_miss=1)] + [idle()] * 5
    _, status = statuses(records)
    print("MON_STATUS:", [hex(v) for v in status])
    assert not any(bit(status, mon.ST_LOL_SLIP)) and not any(bit(status, mon.ST_LOL_EVM))
    assert rises(bit(status, mon.ST_LOL_MISS)) == [10]
    assert all(bit(status, mon.ST_LOL_HOLD)[2:])


def test_check_without_result_expires():
    """Without a result the check ends 16 clocks after the last training beat and the held slip applies."""
    zero = np.zeros((4, P), dtype=np.int64)
    records = [pilot_record(k, zero, cp_uncorrectable=int(k == 2)) for k in range(8)] + [idle() for _ in range(20)]
    _, status = statuses(records)
    hold = bit(status, mon.ST_LOL_HOLD)
    print("LOL_HOLD:", hold)
    # last training beat in clock 7, open until the end of clock 23, shown one clock late
    assert hold[2:25] == [1] * 23 and hold[25] == 0
    assert rises(bit(status, mon.ST_LOL_SLIP)) == [25]


def test_training_not_in_evm():
    """Training beats far from their references leave the EVM cause alone; pilots set it."""
    rng = np.random.default_rng(3)
    records = []
    for beat in list(range(8)) + list(range(8, 8 + 8 * 6)):
        data = rng.integers(-100, 100, (4, P))
        records.append(pilot_record(beat, data, cfg_mon_lol=0x0000_0200))
        if beat == 7:
            records += [idle(cfg_mon_lol=0x0000_0200)] * 20
    records += [idle(cfg_mon_lol=0x0000_0200)] * 10
    _, status = statuses(records)
    evm = bit(status, mon.ST_LOL_EVM)
    first = rises(evm)
    print("EVM cause rises at", first)
    # the first pilot (beat 8) enters in clock 28; with EVM_SHIFT 0 every pilot is a block
    assert first == [28 + mon.term_latency(P) + 1]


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


def turned_pilot_record(beat, rng, turn, state):
    """A pilot beat with lane 0 at its QPSK corner, X and Y turned by the given quarter turns."""
    tag = frame.frame_tag(P, 0, beat, 0x5D2C47, 0x1B6E93)
    data = rng.integers(-40, 41, (4, P))
    for pol, ref, quarters in ((0, tag.ref_x, turn[0]), (1, tag.ref_y, turn[1])):
        value = complex(-724 if ref & 1 else 724, -724 if ref >> 1 & 1 else 724) * 1j ** quarters
        data[2 * pol, 0] += round(value.real)
        data[2 * pol + 1, 0] += round(value.imag)
    return idle(cp_valid=1, cp_tag=tag.encode(P), seq_state=state, **bus_fields("cp", data))


def pilot_run(turns):
    """Back-to-back pilot beats, each given as (quarter turns of X and Y, sequencer state)."""
    rng = np.random.default_rng(5)
    beats = range(8, 8 + 8 * len(turns), 8)
    records = [turned_pilot_record(beat, rng, turn, state) for beat, (turn, state) in zip(beats, turns)]
    return statuses(records + [idle()] * 20)


def test_pilots_before_dd_not_in_evm():
    """Pilots turned in CPR, right up to DD, stay out of the first EVM block, as at P=64 where every beat is a pilot."""
    # turned X by 90 degrees and Y by 180 in CPR, correct from DD on: blocks of 8 in DD and 64 in LOCKED pass
    turns = [((1, 2), 5)] * 40 + [((0, 0), 7)] * 64 + [((0, 0), 8)] * 64
    model, status = pilot_run(turns)
    assert not any(bit(status, mon.ST_LOL_EVM)), "pilots from CPR reached an EVM block"
    assert [e["lol"] for e in model.expect["lol"]] == [0]
    print("no EVM cause over", len(status), "clocks")

    # the same pilots turned after DD was entered end the lock in the first block
    turns = [((1, 2), 5)] * 40 + [((0, 0), 7)] * 20 + [((1, 2), 7)] * 5 + [((0, 0), 7)] * 64
    _, status = pilot_run(turns)
    first = rises(bit(status, mon.ST_LOL_EVM))
    print("EVM cause rises at", first)
    # a DD block is eight pilots, and the third, DD pilots 17 to 24, ends in clock 40 + 23
    assert first == [40 + 23 + mon.term_latency(P) + 1]


def test_evm_shift_lowered_inside_a_block():
    """Lowering EVM_SHIFT below the pilots of the open block drops it, and blocks of the new length follow."""
    rng = np.random.default_rng(9)
    records = []
    for index, beat in enumerate(range(8, 8 + 8 * 60, 8)):
        turn = (2, 0) if index == 45 else (0, 0)
        rec = turned_pilot_record(beat, rng, turn, 8)
        rec["cfg_mon_lol"] = 0x0006_3003 if index < 40 else 0x0000_3003
        records.append(rec)
    model, status = statuses(records + [idle()] * 20)
    evm = bit(status, mon.ST_LOL_EVM)
    print("EVM cause rises at", rises(evm), "falls at", rises([1 - value for value in evm]))
    # every pilot is a block from pilot 41 on, so the turned pilot 46 alone sets the cause and the next clears it
    assert rises(evm) == [45 + mon.term_latency(P) + 1]
    assert evm[46 + mon.term_latency(P) + 1] == 0


def test_evm_result_in_dd():
    """EVM_VALID rises with the first result after DD is entered, a block of eight pilots, and clears outside DD and LOCKED."""
    turns = [((0, 0), 5)] * 10 + [((0, 0), 7)] * 20 + [((0, 0), 8)] * 10 + [((0, 0), 4)] * 4
    _, status = pilot_run(turns)
    valid = bit(status, mon.ST_EVM_VALID)
    print("EVM_VALID rises at", rises(valid))
    # the eighth DD pilot enters in clock 10 + 7, and EVM_VALID follows LOL_EVM by a clock, as mo_lol does
    assert rises(valid) == [10 + 7 + mon.term_latency(P) + 2]
    assert valid[40 + 1] == 1 and valid[40 + 2] == 0 and not any(bit(status, mon.ST_LOL_EVM))


# Pilot SNR, training BER, frequency split and capture. Expected values are
# formed here from the specification's formulas, not from the model's helpers.

BEATS = 16384 // P
RNG_SEED = 7


def symbol_beat_record(sf, beat, data, **extra):
    tag = frame.frame_tag(P, sf, beat, frame_seed("x"), frame_seed("y"))
    for name, value in extra.pop("tag", {}).items():
        setattr(tag, name, value)
    return idle(cp_valid=1, cp_tag=tag.encode(P), **bus_fields("cp", data), **extra), tag


def frame_seed(pol):
    from zmdv.model import fxp
    return fxp.SEED_X if pol == "x" else fxp.SEED_Y


def reference_lanes(tag, lanes, level):
    """Reference components (rows xi, xq, yi, yq) of the first lanes of a tagged beat."""
    out = np.zeros((4, lanes), dtype=np.int64)
    for pol, ref in enumerate((tag.ref_x, tag.ref_y)):
        for lane in range(lanes):
            for part in range(2):
                out[2 * pol + part, lane] = -level if (ref >> (2 * lane + part)) & 1 else level
    return out


def superframes(count, rng, noise, level=724, fmt_records=None, start_sf=0, flips=()):
    """Records of count superframes of cpr output: references plus noise, data random.

    Returns the records and, per superframe, the pilot error powers and the
    training bit errors, counted here.
    """
    records, pilot_power, bit_errors = [], [], []
    for sf in range(start_sf, start_sf + count):
        powers = np.zeros((2, 0), dtype=np.int64)
        errors = [0, 0]
        for beat in range(BEATS):
            base = frame.frame_tag(P, sf, beat, frame_seed("x"), frame_seed("y"))
            data = rng.integers(-900, 900, (4, P))
            if base.plt or base.trn:
                data = reference_lanes(base, P, level) + rng.integers(-noise, noise + 1, (4, P))
                data[:, 1:] = data[:, 1:] if base.trn else rng.integers(-900, 900, (4, P - 1))
            for lane, part in flips if base.trn and beat == 0 else ():
                data[part, lane] = -data[part, lane]
            if base.plt:
                error = data[:, 0] - reference_lanes(base, 1, level)[:, 0]
                powers = np.concatenate([powers, [[error[0] ** 2 + error[1] ** 2], [error[2] ** 2 + error[3] ** 2]]], axis=1)
            if base.trn:
                ref = reference_lanes(base, P, level)
                for pol in range(2):
                    rows = data[2 * pol: 2 * pol + 2]
                    errors[pol] += int(np.sum((rows < 0) != (ref[2 * pol: 2 * pol + 2] < 0)))
                    if level == 972:
                        errors[pol] += int(np.sum((rows > -648) & (rows < 648)))
            rec, _ = symbol_beat_record(sf, beat, data, seq_state=5)
            records.append(rec)
        pilot_power.append(powers)
        bit_errors.append(errors)
    return records, pilot_power, bit_errors


def reg_events(model, stream):
    return [{k: v for k, v in e.items() if not k.startswith("_") and k != "clock"} for e in model.expect[stream]]


def test_snr_evm_and_ber_windows():
    rng = np.random.default_rng(RNG_SEED)
    records, powers, errors = superframes(3, rng, noise=120, flips=((0, 0), (3, 1), (5, 2)))
    # one more sof beat closes the second window of one superframe
    closing, _ = symbol_beat_record(3, 0, np.zeros((4, P), dtype=np.int64), seq_state=5)
    meas = 0x0000_0000
    records = [dict(r, cfg_mon_meas=meas) for r in records + [closing]]
    model = run(mon.MonModel(P), records)
    snr = reg_events(model, "snr")
    ber = reg_events(model, "ber")
    print("snr windows:", snr)
    print("ber windows:", ber)
    assert len(snr) == 3 and len(ber) == 3, "one window per superframe, shift 0"
    for index in range(3):
        for pol, name in enumerate(("x", "y")):
            total = int(powers[index][pol].sum())
            mean = total * 257 // (1 << 16)
            assert snr[index][f"mse_{name}"] == mean
            assert snr[index][f"snr_{name}"] == min((1 << 28) // mean, (1 << 24) - 1)
            evm = int(np.floor(np.sqrt(mean * 4096.0)))
            got_evm = (snr[index]["evm"] >> (16 * pol)) & 0xFFFF
            assert abs(got_evm - evm) <= 1 and got_evm ** 2 <= mean * 4096 < (got_evm + 1) ** 2
            # 120 LSB uniform noise per component: about 2 x 120^2 / 3 error power
            print(f"window {index} pol {name}: M {mean}, SNR {10 * np.log10(snr[index][f'snr_{name}'] / 256):.2f} dB")
        assert ber[index]["ber_x"] == errors[index][0] and ber[index]["ber_y"] == errors[index][1]
        assert ber[index]["ber_bits"] == 2 * 64
        assert snr[index]["blocks"] == index + 1 and ber[index]["windows"] == index + 1
    assert ber[0]["ber_x"] + ber[0]["ber_y"] >= 3, "the flipped training components count as errors"


def test_window_of_four_superframes():
    rng = np.random.default_rng(RNG_SEED + 1)
    records, powers, _ = superframes(6, rng, noise=60)
    closing, _ = symbol_beat_record(6, 0, np.zeros((4, P), dtype=np.int64), seq_state=5)
    records = [dict(r, cfg_mon_meas=0x0000_0202) for r in records + [closing]]
    # the window of superframes 0 to 3 closes on the sof beat of 4; the next one is still open at the end
    model = run(mon.MonModel(P), records)
    snr = reg_events(model, "snr")
    assert len(snr) == 1 and snr[0]["blocks"] == 1
    total = int(sum(powers[k][0].sum() for k in range(4)))
    assert snr[0]["mse_x"] == total * 257 // (1 << 18)


def test_dropped_window():
    rng = np.random.default_rng(RNG_SEED + 2)
    records, _, _ = superframes(1, rng, noise=60)
    records = records[:BEATS // 2] + records[BEATS // 2 + 1:]
    closing, _ = symbol_beat_record(1, 0, np.zeros((4, P), dtype=np.int64), seq_state=5)
    records = [dict(r, cfg_mon_meas=0) for r in records + [closing]]
    model = run(mon.MonModel(P), records)
    snr = reg_events(model, "snr")
    ber = reg_events(model, "ber")
    # the missing beat holds a pilot: the SNR window is dropped, the BER window is whole
    assert snr == [dict(snr_x=0, snr_y=0, evm=0, mse_x=0, mse_y=0, blocks=0, snr_drops=1)]
    assert len(ber) == 1 and ber[0]["windows"] == 1


def test_16qam_training_bits_and_level_errors():
    rng = np.random.default_rng(RNG_SEED + 3)
    records, _, errors = superframes(1, rng, noise=400, level=972)
    closing, _ = symbol_beat_record(1, 0, np.zeros((4, P), dtype=np.int64), seq_state=5)
    records = records + [closing]
    # the format is committed on the first beat
    records[0] = dict(records[0], cm_pend_format=1, cp_tag=records[0]["cp_tag"] | 1)
    records = [dict(r, cfg_mon_meas=0) for r in records]
    model = run(mon.MonModel(P), records)
    ber = reg_events(model, "ber")
    print("16QAM training errors", errors[0], "window", ber)
    assert ber[0]["ber_bits"] == 4 * 64
    assert (ber[0]["ber_x"], ber[0]["ber_y"]) == tuple(errors[0]) and sum(errors[0]) > 0


def test_frequency_split():
    f0, f1, f2 = 0x000100, 0xFFF000, 0xFFF010
    records = [idle(fo_freq=f0) for _ in range(3)] + [idle(fo_freq=f0, sy_corr_valid=1)]
    records += [idle(fo_freq=f0) for _ in range(8)] + [idle(fo_freq=f1) for _ in range(4)]
    records += [idle(fo_freq=f2) for _ in range(3)] + [idle(fo_freq=f2, seq_clear=1), idle(fo_freq=f2)]
    model = run(mon.MonModel(P), records)
    events = [(e["coarse"], e["fine"], e["clock"]) for e in model.expect["freq"]]
    print("frequency events:", events)
    # F of clock 12, the ninth after the strobe and the first with the new estimate, becomes the coarse
    # word, seen in clock 13; seq_clear in clock 19 zeroes it from clock 20
    assert events == [(0, 0x100, 1), (-0x1000, 0, 13), (-0x1000, 0x10, 17), (0, -0xFF0, 20)]


def raw_record(beat):
    """ADC buses of beat number beat: sample values that name the beat and the lane."""
    lanes = np.array([[(beat * 7 + 16 * k + s) % 256 - 128 for s in range(2 * P)] for k in range(4)])
    return {f"adc_{bus}": int(sum((int(v) & 0xFF) << (8 * s) for s, v in enumerate(lanes[k])))
            for k, bus in enumerate(frame.BUS_NAMES)}, lanes


def capture_run(ctrl, plan, beats):
    """Run a raw capture: plan maps a clock to a command, beats is the number of clocks with a beat."""
    records, sent = [], []
    for clock in range(beats):
        buses, lanes = raw_record(clock)
        records.append(idle(adc_valid=1, cfg_mon_cap_ctrl=ctrl, cfg_mon_cap_cmd=plan.get(clock, 0), **buses))
        sent.append(lanes)
    return records, sent


def entries_of(lanes):
    return [sum((int(lanes[k][s]) & 0xFF) << (8 * k) for k in range(4)) for s in range(2 * P)]


def test_capture_raw_host_trigger_with_pre_depth():
    rows = 4096 // (2 * P)
    ctrl = 40 << 16
    records, sent = capture_run(ctrl, {10: 1, 100: 2}, 100 + rows + 10)
    model = run(mon.MonModel(P), records)
    states = [(e["state"], e.get("clock"), e.get("_earliest"), e.get("_latest")) for e in model.expect["cap_state"]]
    print("capture states:", states)
    # ARM in clock 10 (first access clock): ARMED from 11; TRIGGER in 100: the beat of 101 is the trigger beat
    assert states[:2] == [(1, 11, None, None), (2, 102, None, None)]
    assert states[2][0] == 3 and states[2][2] == 101 + rows - 40 and states[2][3] == 101 + rows - 40 + 2
    assert model.expect["cap_k"][-1]["k"] == 40
    assert model.expect["cap_cause"][-1]["cause"] == 1
    words = list(model.record_words())
    expected = sum((entries_of(sent[b]) for b in range(101 - 40, 101 - 40 + rows)), [])
    assert words == expected


def test_capture_pre_limited_by_beats_and_arm_trigger():
    rows = 4096 // (2 * P)
    # 1000 beats of PRE clamp to R - 1, only 5 beats written before the trigger
    records, sent = capture_run(0x1FF << 16, {10: 1, 15: 2}, 20 + rows)
    model = run(mon.MonModel(P), records)
    assert model.expect["cap_k"][-1]["k"] == 5
    assert list(model.record_words()) == sum((entries_of(sent[b]) for b in range(11, 11 + rows)), [])
    records, sent = capture_run(0x10 << 16, {10: 3}, 20 + rows)
    model = run(mon.MonModel(P), records)
    assert [e["k"] for e in model.expect["cap_k"]] == []
    assert list(model.record_words()) == sum((entries_of(sent[b]) for b in range(11, 11 + rows)), [])


def test_capture_events_missed_and_lowest_cause():
    rows = 4096 // (2 * P)
    ctrl = (1 << 4) | (1 << 6) | (1 << 7) | (8 << 16)
    records, _ = capture_run(ctrl, {10: 1}, 60 + rows)
    # LOL and a commit rise together in clock 30: LOL (2) is recorded, then a host trigger is missed
    records[30] = dict(records[30], mo_lol=1, dm_tok=1)
    records[31] = dict(records[31], mo_lol=1, cfg_mon_cap_cmd=2)
    model = run(mon.MonModel(P), records)
    assert [e["cause"] for e in model.expect["cap_cause"]] == [2]
    assert [(e["missed"], e["clock"]) for e in model.expect["cap_missed"]] == [(1, 32)]
    assert model.expect["cap_k"][-1]["k"] == 8
    # a disabled event (slip) does not trigger
    records, _ = capture_run(ctrl, {10: 1}, 100)
    records[40] = dict(records[40], cp_uncorrectable=1)
    model = run(mon.MonModel(P), records)
    assert [e["state"] for e in model.expect["cap_state"]] == [1]


def test_capture_window_reads_and_abort():
    rows = 4096 // (2 * P)
    records, sent = capture_run(0, {5: 3}, 10 + rows)
    reads = [idle(adc_valid=0, mo_win_req=1, mo_win_addr=w) for w in (0, 17)]
    records += [reads[0]] * 4 + [idle(adc_valid=0)] + [reads[1]] * 4 + [idle(adc_valid=0, mo_win_req=1, mo_win_we=1)] * 4
    records += [idle(adc_valid=0, cfg_mon_cap_cmd=4 | 1)] + [idle(adc_valid=0, mo_win_req=1)] * 4
    model = run(mon.MonModel(P), records)
    start = 10 + rows
    window = [(e["clock"], e["rdata"], e["err"]) for e in model.expect["window"]]
    print("window answers:", window)
    assert window[0] == (start + 3, entries_of(sent[6])[0], 0)
    assert window[1] == (start + 8, entries_of(sent[7])[1], 0)
    assert window[2] == (start + 12, 0, 1)
    assert window[3] == (start + 17, 0, 1), "ABORT wins over ARM, so the record is gone"
    assert model.expect["cap_state"][-1]["state"] == 0
