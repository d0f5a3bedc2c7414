"""Bring-up of zm_mon: capture write and read, triggers, window refusals, SNR and BER."""

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from zmdv.model import frame, fxp
from zmdv.sim import params_from_env

ARM, TRIGGER, ABORT = 1, 2, 4
IDLE, ARMED, POST, DONE = 0, 1, 2, 3
RO = {name: word for word, name in enumerate(
    ("SNR_X", "SNR_Y", "EVM", "MSE_X", "MSE_Y", "MEAS_STATUS", "BER_X", "BER_Y", "BER_BITS",
     "FREQ_COARSE", "FREQ_FINE", "CAP_STATUS", "CAP_FRAME"))}
SEED_X, SEED_Y = 0x5D2C47, 0x1B6E93


def log(dut, text):
    dut._log.info(text)


def pack(values, width):
    mask = (1 << width) - 1
    return sum((int(v) & mask) << (k * width) for k, v in enumerate(values))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Bench:
    """Drives zm_mon one clock at a time and keeps what it presented."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.p = params_from_env()["P"]
        self.rows = 2048 // self.p
        self.rng = random.Random(seed)
        self.clock = 0
        self.adc_beats = []
        self.cp_beats = []
        self.sym_beat = 0

    def regs(self, name):
        return int(self.dut.mo_regs.value) >> (32 * RO[name]) & 0xFFFFFFFF

    def cap_state(self):
        return self.regs("CAP_STATUS") & 3

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
        zero = ("adc_valid", "adc_xi", "adc_xq", "adc_yi", "adc_yq", "ig_stat_valid", "ig_power_x",
                "ig_power_y", "ig_clip_x", "ig_clip_y", "sy_frame_miss", "sy_frame_ok", "sy_corr_valid",
                "cp_valid", "cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag", "cp_uncorrectable", "dm_tok",
                "cm_pend_format", "fo_freq", "cfg_mon_cap_ctrl", "cfg_mon_cap_cmd", "seq_clear",
                "mo_win_req", "mo_win_we", "mo_win_addr", "mo_win_wdata")
        for name in zero:
            getattr(dut, name).value = 0
        dut.cfg_mon_los.value = 0x0040_0020
        dut.cfg_mon_watchdog.value = 0
        dut.cfg_mon_lol.value = 0x0006_3003
        dut.cfg_mon_meas.value = 0x0000_0402
        dut.seq_state.value = 8
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self, adc=0.0, cp=0.0, cmd=0, dm_tok=0, tag_fn=None, symbols_fn=None):
        """Drive one clock: random ADC and cpr beats with the given probabilities."""
        dut, p, rng = self.dut, self.p, self.rng
        dut.cfg_mon_cap_cmd.value = cmd
        dut.dm_tok.value = dm_tok
        adc_valid = int(rng.random() < adc)
        dut.adc_valid.value = adc_valid
        if adc_valid:
            lanes = [[rng.randrange(256) for _ in range(2 * p)] for _ in range(4)]
            for name, values in zip(("adc_xi", "adc_xq", "adc_yi", "adc_yq"), lanes):
                getattr(dut, name).value = pack(values, 8)
            self.adc_beats.append((self.clock, lanes))
        cp_valid = int(rng.random() < cp)
        dut.cp_valid.value = cp_valid
        if cp_valid:
            if symbols_fn:
                lanes, tag = symbols_fn(self.sym_beat)
            else:
                lanes = [[rng.randrange(-2048, 2048) for _ in range(p)] for _ in range(4)]
                beat = self.sym_beat % (fxp.SF_LEN // p)
                tag = frame.frame_tag(p, 7 + self.sym_beat // (fxp.SF_LEN // p), beat, SEED_X, SEED_Y)
            for name, values in zip(("cp_xi", "cp_xq", "cp_yi", "cp_yq"), lanes):
                getattr(dut, name).value = pack(values, 12)
            dut.cp_tag.value = tag.encode(p)
            self.cp_beats.append((self.clock, lanes, tag))
            self.sym_beat += 1
        else:
            dut.cp_tag.value = 0
        await FallingEdge(dut.clk)
        self.clock += 1

    async def window(self, word, write=False):
        """One window access: returns the data, the error and the clocks to the acknowledge."""
        dut = self.dut
        for name in ("adc_valid", "cp_valid", "cfg_mon_cap_cmd", "dm_tok"):
            getattr(dut, name).value = 0
        dut.mo_win_req.value = 1
        dut.mo_win_we.value = int(write)
        dut.mo_win_addr.value = word
        dut.mo_win_wdata.value = 0x5A5A5A5A
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            waited += 1
            if int(dut.mo_win_ack.value):
                data, err = int(dut.mo_win_rdata.value), int(dut.mo_win_err.value)
                break
            assert waited < 20, "no window acknowledge"
        # hold the request through the acknowledge clock, drop it after
        await RisingEdge(dut.clk)
        dut.mo_win_req.value = 0
        await FallingEdge(dut.clk)
        return data, err, waited


def raw_entry(lanes, k):
    return lanes[0][k] | lanes[1][k] << 8 | lanes[2][k] << 16 | lanes[3][k] << 24


def symbol_entry(lanes, k, p):
    pol = 0 if k < p else 2
    lane = k % p
    return (lanes[pol][lane] & 0xFFFF) | (lanes[pol + 1][lane] & 0xFFFF) << 16


def expected_record(beats, arm_clock, trigger_clock, pre, rows):
    """Beats of the record per the specification: K before the trigger beat, R in all."""
    written = [b for b in beats if b[0] > arm_clock]
    index = next(i for i, b in enumerate(written) if b[0] > trigger_clock)
    kept = min(min(pre, rows - 1), index)
    return written[index - kept: index - kept + rows], kept, written[index]


async def read_record(bench, entries):
    words = []
    for word in range(entries):
        data, err, waited = await bench.window(word)
        assert err == 0, f"read of word {word} refused"
        assert waited == 3, f"word {word} acknowledged after {waited} clocks"
        words.append(data)
    return words


async def capture_run(bench, source, pre, trigger_after, event):
    """Arm, trigger after some beats, wait for DONE and compare the whole record."""
    dut, p, rows = bench.dut, bench.p, bench.rows
    dut.cfg_mon_cap_ctrl.value = source | (0x80 if event else 0) | pre << 16
    adc, cp = (0.7, 0.0) if source == 0 else (0.0, 0.6)
    await bench.step(adc, cp, cmd=ARM)
    arm_clock = bench.clock - 1
    beats = bench.adc_beats if source == 0 else bench.cp_beats
    while len([b for b in beats if b[0] > arm_clock]) < trigger_after:
        await bench.step(adc, cp)
    await bench.step(adc, cp, cmd=0 if event else TRIGGER, dm_tok=1 if event else 0)
    trigger_clock = bench.clock - 1
    assert bench.cap_state() == ARMED
    clocks = 0
    while bench.cap_state() != DONE:
        await bench.step(adc, cp)
        clocks += 1
        assert clocks < 20 * rows, "capture never completed"
    status = bench.regs("CAP_STATUS")
    record, kept, trigger = expected_record(beats, arm_clock, trigger_clock, pre, rows)
    assert len(record) == rows, "the bench stopped before the record was complete"
    assert status >> 16 & 0x1FF == kept, f"PRE field {status >> 16 & 0x1FF}, expected {kept}"
    assert status >> 4 & 7 == (5 if event else 1), f"cause {status >> 4 & 7}"
    assert status >> 2 & 1 == source
    assert int(dut.mo_status.value) >> 24 & 1 == 1, "MON_STATUS.CAPTURE low in DONE"
    if source == 1:
        tag = trigger[2]
        assert bench.regs("CAP_FRAME") == tag.sf | tag.beat << 16, "trigger frame position"
    words = await read_record(bench, 4096)
    mismatches = 0
    for word, data in enumerate(words):
        beat, k = divmod(word, 2 * p)
        lanes = record[beat][1]
        want = raw_entry(lanes, k) if source == 0 else symbol_entry(lanes, k, p)
        if data != want:
            mismatches += 1
            if mismatches < 5:
                dut._log.error(f"word {word}: read {data:#010x}, expected {want:#010x}")
    assert mismatches == 0, f"{mismatches} entries differ"
    log(dut, f"source {source}: {rows} beats, {kept} before the trigger, 4096 entries match")


@cocotb.test()
async def capture_raw_host(dut):
    """A raw record with gaps, host trigger, full pre-trigger depth."""
    bench = Bench(dut, 1)
    await bench.start()
    data, err, _ = await bench.window(5)
    assert err == 1 and data == 0, "a read before any capture was answered"
    await capture_run(bench, source=0, pre=100, trigger_after=400, event=False)
    data, err, _ = await bench.window(5, write=True)
    assert err == 1, "a window write was accepted"


@cocotb.test()
async def capture_symbols_event(dut):
    """A symbol record on the commit event, triggered before the pre-trigger depth filled."""
    bench = Bench(dut, 2)
    await bench.start()
    await capture_run(bench, source=1, pre=511, trigger_after=50, event=True)
    await capture_run(bench, source=1, pre=511, trigger_after=600, event=True)


@cocotb.test()
async def capture_commands(dut):
    """Refusals while armed, a missed trigger, abort, and ARM with TRIGGER."""
    bench = Bench(dut, 3)
    await bench.start()
    rows = bench.rows
    dut.cfg_mon_cap_ctrl.value = 0
    await bench.step(0.5, cmd=ARM)
    await bench.step(0.5)
    assert bench.cap_state() == ARMED
    data, err, _ = await bench.window(1)
    assert err == 1 and data == 0, "a read while armed was answered"
    await bench.step(0.5, cmd=TRIGGER)
    await bench.step(1.0)
    await bench.step(1.0, cmd=TRIGGER)
    assert bench.cap_state() == POST
    assert bench.regs("CAP_STATUS") >> 3 & 1, "second trigger did not set MISSED"
    await bench.step(1.0, cmd=ABORT | ARM)
    assert bench.cap_state() == IDLE, "ABORT did not win over ARM"
    await bench.step(1.0, cmd=ARM | TRIGGER)
    arm_clock = bench.clock - 1
    while bench.cap_state() != DONE:
        await bench.step(1.0)
    status = bench.regs("CAP_STATUS")
    assert status >> 16 & 0x1FF == 0 and status >> 3 & 1 == 0, f"status {status:#x}"
    first = next(b for b in bench.adc_beats if b[0] > arm_clock)
    data, err, _ = await bench.window(0)
    assert err == 0 and data == raw_entry(first[1], 0), "ARM with TRIGGER did not start on its first beat"
    await bench.step(0.5, cmd=TRIGGER)
    assert bench.regs("CAP_STATUS") >> 3 & 1 == 0, "a trigger in DONE set MISSED"
    log(dut, f"commands checked, record of {rows} beats")


def corner_symbols(bench, noise, fmt):
    """A symbol source of correct training and pilots plus noise, with frame tags."""
    p = bench.p
    rng = random.Random(44)
    level = 972 if fmt else 724

    def make(index):
        beats_sf = fxp.SF_LEN // p
        beat = index % beats_sf
        tag = frame.frame_tag(p, index // beats_sf, beat, SEED_X, SEED_Y)
        tag.token = int(index == 0)
        lanes = []
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            for dim in range(2):
                values = []
                for lane in range(p):
                    sign = -1 if ref >> (2 * lane + dim) & 1 else 1
                    value = sign * level + round(rng.gauss(0, noise))
                    values.append(max(-2048, min(2047, value)))
                lanes.append(values)
        return lanes, tag

    return make


def expected_snr(bench, window_beats, fmt):
    """Pilot SNR, EVM and MSE of one window, from the specification's arithmetic."""
    level = 972 if fmt else 724
    totals = [0, 0]
    count = 0
    for _, lanes, tag in window_beats:
        if not tag.plt:
            continue
        count += 1
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            err_i = lanes[2 * pol][0] - (-level if ref & 1 else level)
            err_q = lanes[2 * pol + 1][0] - (-level if ref >> 1 & 1 else level)
            totals[pol] += err_i * err_i + err_q * err_q
    assert count == 255
    results = []
    for total in totals:
        mean = min(total * 257 >> 16, (1 << 25) - 1)
        snr = (1 << 24) - 1 if mean == 0 else min((1 << 28) // mean, (1 << 24) - 1)
        evm = min(math.isqrt(mean << 12), 0xFFFF)
        results.append((snr, evm, mean))
    return results


def expected_ber(window_beats, fmt):
    errors, bits = [0, 0], 0
    for _, lanes, tag in window_beats:
        if not tag.trn:
            continue
        p = len(lanes[0])
        bits += p * (4 if fmt else 2)
        for pol, ref in ((0, tag.ref_x), (1, tag.ref_y)):
            for lane in range(p):
                for dim in range(2):
                    value = lanes[2 * pol + dim][lane]
                    negative = ref >> (2 * lane + dim) & 1
                    errors[pol] += int((value < 0) != bool(negative))
                    errors[pol] += int(bool(fmt) and -648 < value < 648)
    return errors, bits


async def measure(dut, fmt, noise):
    """One-superframe windows of noisy corners give the SNR, EVM and BER of the arithmetic."""
    bench = Bench(dut, 4 + fmt)
    await bench.start()
    p = bench.p
    dut.cfg_mon_meas.value = 0x0000_0000
    dut.cm_pend_format.value = fmt
    make = corner_symbols(bench, noise=noise, fmt=fmt)
    beats_sf = fxp.SF_LEN // p
    while bench.sym_beat < 2 * beats_sf + 1:
        await bench.step(0.0, 0.9, symbols_fn=make)
    for _ in range(80):
        await bench.step()
    status = bench.regs("MEAS_STATUS")
    assert status & 0xFF == 2 and status >> 16 & 0xFF == 2, f"MEAS_STATUS {status:#x}"
    window = [b for b in bench.cp_beats if beats_sf <= b[2].sf * beats_sf + b[2].beat < 2 * beats_sf]
    (snr_x, evm_x, mse_x), (snr_y, evm_y, mse_y) = expected_snr(bench, window, fmt)
    got = (bench.regs("SNR_X"), bench.regs("SNR_Y"), bench.regs("EVM"), bench.regs("MSE_X"),
           bench.regs("MSE_Y"))
    want = (snr_x, snr_y, evm_x | evm_y << 16, mse_x, mse_y)
    assert got == want, f"read {got}, expected {want}"
    errors, bits = expected_ber(window, fmt)
    got = (bench.regs("BER_X"), bench.regs("BER_Y"), bench.regs("BER_BITS"))
    assert got == (errors[0], errors[1], bits), f"BER read {got}, expected {errors}, {bits}"
    log(dut, f"SNR {10 * math.log10(snr_x / 256):.2f} dB, EVM {100 * evm_x / 65536:.2f} %, "
        f"BER {errors[0]}/{bits}")


@cocotb.test()
async def snr_and_ber_qpsk(dut):
    await measure(dut, fmt=0, noise=400.0)


@cocotb.test()
async def snr_and_ber_16qam(dut):
    """The format comes from the token beat, and the level bits count in 16QAM."""
    await measure(dut, fmt=1, noise=170.0)


def turned_pilots(bench, plan):
    """Pilot beats back to back, lane 0 at its QPSK corner turned by the quarter turns of X and Y in the plan."""
    p = bench.p
    rng = random.Random(45)
    beats = [(fxp.TRN_LEN + fxp.BLK_LEN * k) // p for k in range(len(plan))]

    def make(index):
        tag = frame.frame_tag(p, 0, beats[index], SEED_X, SEED_Y)
        lanes = [[rng.randrange(-1000, 1001) for _ in range(p)] for _ in range(4)]
        for pol, ref, quarters in ((0, tag.ref_x, plan[index][0]), (1, tag.ref_y, plan[index][1])):
            value = complex(-724 if ref & 1 else 724, -724 if ref >> 1 & 1 else 724) * 1j ** quarters
            lanes[2 * pol][0] = round(value.real) + rng.randrange(-40, 41)
            lanes[2 * pol + 1][0] = round(value.imag) + rng.randrange(-40, 41)
        return lanes, tag

    return make


async def pilot_states(bench, plan, states, lol_words=None):
    """Drive one pilot per clock in the given sequencer states, then idle, and return MON_STATUS by clock.

    lol_words gives MON_LOL for each of those clocks, where it changes.
    """
    dut = bench.dut
    bench.sym_beat = 0
    make = turned_pilots(bench, plan)
    status = {}
    first = bench.clock
    for index, state in enumerate(states):
        dut.seq_state.value = state
        if lol_words is not None:
            dut.cfg_mon_lol.value = lol_words[index]
        await bench.step(0.0, 1.0, symbols_fn=make)
        status[bench.clock] = int(dut.mo_status.value)
    for _ in range(20):
        await bench.step()
        status[bench.clock] = int(dut.mo_status.value)
    return first, status


@cocotb.test()
async def pilots_before_dd(dut):
    """Pilots turned in CPR up to the clock before DD stay out of the first EVM block."""
    bench = Bench(dut, 7)
    await bench.start()
    p = bench.p
    latency = 5 + (max(1, (p - 1).bit_length()) + 1) // 2
    dut.cfg_mon_lol.value = 0x0006_3003

    # turned X by 90 degrees and Y by 180 in CPR, correct from DD on
    plan = [(1, 2)] * 40 + [(0, 0)] * 128
    _, status = await pilot_states(bench, plan, [5] * 40 + [7] * 64 + [8] * 64)
    lol = [clock for clock, word in status.items() if word >> 4 & 1 or word >> 6 & 1]
    assert not lol, f"loss of lock in clocks {lol[:5]} from pilots before DD"
    log(dut, f"P={p}: 40 turned pilots in CPR, 128 in DD and LOCKED, no EVM cause")

    # five turned pilots after the 20th in DD set the cause when their block of eight ends
    plan = [(1, 2)] * 40 + [(0, 0)] * 20 + [(1, 2)] * 5 + [(0, 0)] * 64
    first, status = await pilot_states(bench, plan, [5] * 40 + [7] * 89)
    rise = min(clock for clock, word in status.items() if word >> 6 & 1)
    want = first + 40 + 23 + latency + 1
    assert rise == want, f"LOL_EVM rose in clock {rise}, expected {want}"
    log(dut, f"P={p}: five turned pilots in DD set LOL_EVM {rise - first - 63} clocks after the block's last pilot")


@cocotb.test()
async def evm_result_in_dd(dut):
    """EVM_VALID rises a clock after the result of the first DD block of eight pilots and falls outside DD and LOCKED."""
    bench = Bench(dut, 8)
    await bench.start()
    p = bench.p
    latency = 5 + (max(1, (p - 1).bit_length()) + 1) // 2
    dut.cfg_mon_lol.value = 0x0006_3003
    plan = [(0, 0)] * 44
    first, status = await pilot_states(bench, plan, [5] * 10 + [7] * 20 + [8] * 10 + [4] * 4)
    valid = [clock for clock, word in status.items() if word >> 14 & 1]
    log(dut, f"P={p}: EVM_VALID from clock {valid[0] - first} to {valid[-1] - first}")
    assert valid[0] == first + 10 + 7 + latency + 2, f"EVM_VALID rose in clock {valid[0] - first}"
    assert valid[-1] == first + 40 + 1, f"EVM_VALID fell after clock {valid[-1] - first}"
    assert len(valid) == valid[-1] - valid[0] + 1, "EVM_VALID fell inside DD or LOCKED"
    lol = [clock for clock, word in status.items() if word >> 6 & 1]
    assert not lol, f"EVM cause in clocks {lol[:5]} on clean pilots"


@cocotb.test()
async def evm_shift_lowered(dut):
    """Lowering EVM_SHIFT below the pilots of the open block drops it, and every later pilot is a block."""
    bench = Bench(dut, 9)
    await bench.start()
    p = bench.p
    latency = 5 + (max(1, (p - 1).bit_length()) + 1) // 2
    plan = [(0, 0)] * 45 + [(2, 0)] + [(0, 0)] * 14
    words = [0x0006_3003] * 40 + [0x0000_3003] * 20
    first, status = await pilot_states(bench, plan, [8] * 60, words)
    evm = [clock - first for clock, word in status.items() if word >> 6 & 1]
    log(dut, f"P={p}: EVM_SHIFT 6 to 0 after 40 pilots, LOL_EVM in clocks {evm}")
    # the turned 46th pilot is a block of its own, and the next pilot clears the cause
    assert evm == [45 + latency + 1], f"LOL_EVM in clocks {evm}"


@cocotb.test()
async def reset_mid_capture(dut):
    """A reset in POST empties the capture, and a read right after it is refused."""
    bench = Bench(dut, 6)
    await bench.start()
    dut.cfg_mon_cap_ctrl.value = 0x0000_0000
    await bench.step(1.0, cmd=ARM | TRIGGER)
    for _ in range(20):
        await bench.step(1.0)
    assert bench.cap_state() == POST
    dut.rst_n.value = 0
    await bench.step(1.0)
    assert bench.cap_state() == IDLE and bench.regs("CAP_STATUS") == 0, "reset left the capture"
    assert int(dut.mo_win_ack.value) == 0
    dut.rst_n.value = 1
    data, err, waited = await bench.window(3)
    assert err == 1 and data == 0 and waited == 3, "read after reset answered"
    await bench.step(1.0, cmd=ARM | TRIGGER)
    while bench.cap_state() != DONE:
        await bench.step(1.0)
    log(dut, "capture restarted after a reset in mid-record")
