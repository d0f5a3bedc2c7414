"""zm_cdeq unit testbench: transforms, overlap-save, bank switch, window and reset."""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from cdeq import model
from zmdv.sim import params_from_env

SW = 12
LANE_MASK = (1 << SW) - 1
CD_BASE_BANK1 = 512
SB_TOK = 1

# Implementation noise at a -18 dBFS input must stay 17 dB under the 18 dB
# channel noise of the accuracy case, a penalty below 0.1 dB.
MIN_SNR_DB = 35.0


def pack(lanes):
    value = 0
    for index, lane in enumerate(lanes):
        value |= (int(lane) & LANE_MASK) << (SW * index)
    return value


def unpack(value, count):
    lanes = np.empty(count, dtype=np.int64)
    for index in range(count):
        lane = (value >> (SW * index)) & LANE_MASK
        lanes[index] = lane - (1 << SW) if lane >> (SW - 1) else lane
    return lanes


def coef_word(re, im, junk=0):
    return (int(re) & 0xFFF) | ((int(im) & 0xFFF) << 16) | (junk & 0xF000F000)


def cd_taps(p, spread=0.8, points=1024):
    """All-pass chirp with a delay of P samples, fitted to 2P + 1 taps."""
    freq = np.linspace(-1.0, 1.0, points, endpoint=False)
    strength = spread * 2 * p * np.pi / 4
    target = np.exp(1j * strength * freq**2) * np.exp(-1j * np.pi * freq * p)
    n = np.arange(2 * p + 1)
    basis = np.exp(-1j * np.pi * freq[:, None] * n[None, :])
    taps, *_ = np.linalg.lstsq(basis, target, rcond=None)
    return taps


def quantized_set(taps, p):
    """Coefficients of a response, scaled below unit magnitude; returns (re, im, scale)."""
    spectrum = np.fft.fft(np.concatenate([taps, np.zeros(4 * p - taps.size)]))
    scale = 1023.0 / np.max(np.abs(spectrum))
    re = np.rint(spectrum.real * scale).astype(np.int64)
    im = np.rint(spectrum.imag * scale).astype(np.int64)
    assert np.all(re * re + im * im <= 1024 * 1024)
    return re, im, scale / 1024.0


def random_beats(rng, count, p, rms):
    beats = np.rint(rng.normal(0.0, rms, (count, 4, 2 * p)))
    return np.clip(beats, -2048, 2047).astype(np.int64)


class Harness:
    """Drives zm_cdeq one clock at a time and records what crosses its ports."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.p = params_from_env()["P"]
        self.points = 4 * self.p
        self.stages = self.points.bit_length() - 1
        self.latency = model.latency(self.p)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.epoch = 0
        self.beats = []
        self.outputs = []
        self.writes = []
        self.resets = []
        self.tokens = []
        self.lock = 0
        self.pend = 0
        self.queue = deque()
        self.access = None
        self.idle_gap = 0
        self.results = []
        self.reset_banks()

    def reset_banks(self):
        self.banks = [
            [np.full(self.points, 1024, dtype=np.int64), np.zeros(self.points, dtype=np.int64)]
            for _ in range(2)
        ]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.idle_inputs()
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.ig_valid.value = 0
        for name in ("ig_xi", "ig_xq", "ig_yi", "ig_yq"):
            getattr(dut, name).value = 0
        dut.ig_sb.value = 0
        dut.cm_pend_cd_bank.value = 0
        dut.cm_bank_lock.value = 0
        dut.cd_win_req.value = 0
        dut.cd_win_we.value = 0
        dut.cd_win_addr.value = 0
        dut.cd_win_wdata.value = 0

    def select(self, delay):
        """Bank select seen by the window: the last token at least delay clocks old."""
        value = 0
        for cycle, epoch, bank in self.tokens:
            if epoch == self.epoch and cycle + delay <= self.cycle:
                value = bank
        return value

    def read(self, bank, index):
        self.queue.append({"we": 0, "addr": bank * CD_BASE_BANK1 + index, "wdata": 0})

    def write(self, bank, index, re, im, junk=0):
        word = coef_word(re, im, junk)
        self.queue.append({"we": 1, "addr": bank * CD_BASE_BANK1 + index, "wdata": word})

    def raw(self, we, addr, wdata=0):
        self.queue.append({"we": we, "addr": addr, "wdata": wdata})

    def expect_access(self, access):
        """Outcome of an access from the rules, sampled in the clock it is seen."""
        addr = access["addr"]
        bank = (addr >> 9) & 1
        index = addr & 0x1FF
        error = (addr >> 10) != 0 or index >= self.points
        if access["we"] and not error:
            busy = bank in (self.select(1), self.select(4 * self.stages))
            error = bool(self.lock) or busy
        rdata = 0
        if not error and not access["we"]:
            re, im = self.banks[bank][0][index], self.banks[bank][1][index]
            rdata = coef_word(re, im)
        if not error and access["we"]:
            word = access["wdata"]
            re = ((word & 0xFFF) ^ 0x800) - 0x800
            im = (((word >> 16) & 0xFFF) ^ 0x800) - 0x800
            self.banks[bank][0][index] = re
            self.banks[bank][1][index] = im
            self.writes.append((self.cycle + 2, self.epoch, bank, index, re, im))
        access["expect"] = (int(error), rdata)

    async def step(self, beat=None, sb=0, rst_n=1):
        dut = self.dut
        in_reset = not rst_n
        dut.rst_n.value = rst_n
        dut.cm_bank_lock.value = self.lock
        dut.cm_pend_cd_bank.value = self.pend

        # input beat
        if beat is not None:
            dut.ig_valid.value = 1
            dut.ig_xi.value = pack(beat[0])
            dut.ig_xq.value = pack(beat[1])
            dut.ig_yi.value = pack(beat[2])
            dut.ig_yq.value = pack(beat[3])
            dut.ig_sb.value = sb
        else:
            # bubbles carry junk so that nothing may take them
            dut.ig_valid.value = 0
            for name in ("ig_xi", "ig_xq", "ig_yi", "ig_yq"):
                getattr(dut, name).value = self.rng.getrandbits(SW * 2 * self.p)
            dut.ig_sb.value = self.rng.randrange(256)
        if beat is not None and not in_reset:
            if sb & SB_TOK:
                self.tokens.append((self.cycle, self.epoch, self.pend))
            bank = self.select(0) if not sb & SB_TOK else self.pend
            self.beats.append(
                {"cycle": self.cycle, "epoch": self.epoch, "data": beat.copy(), "sb": sb, "bank": bank}
            )

        # window request, held until the acknowledge
        if self.access is None and self.queue and self.idle_gap == 0:
            self.access = self.queue.popleft()
        if self.access is not None and "expect" not in self.access and not in_reset:
            self.access["start"] = self.cycle
            self.expect_access(self.access)
        if self.access is not None:
            dut.cd_win_req.value = 1
            dut.cd_win_we.value = self.access["we"]
            dut.cd_win_addr.value = self.access["addr"]
            dut.cd_win_wdata.value = self.access["wdata"]
        else:
            dut.cd_win_req.value = 0
            dut.cd_win_we.value = self.rng.randrange(2)
            dut.cd_win_addr.value = self.rng.randrange(4096)
        self.idle_gap = max(0, self.idle_gap - 1)

        await RisingEdge(dut.clk)

        # outputs of this clock
        valid = int(dut.cd_valid.value)
        ack = int(dut.cd_win_ack.value)
        if in_reset:
            assert not valid and not ack, f"clock {self.cycle}: transfer while in reset"
            self.enter_reset()
        if valid:
            names = ("cd_xi", "cd_xq", "cd_yi", "cd_yq")
            data = np.stack([unpack(getattr(dut, n).value.to_unsigned(), 2 * self.p) for n in names])
            self.outputs.append({"cycle": self.cycle, "data": data, "sb": int(dut.cd_sb.value)})
        if ack:
            assert self.access is not None and "expect" in self.access, (
                f"clock {self.cycle}: acknowledge without a request"
            )
            assert self.cycle - self.access["start"] == 3, (
                f"clock {self.cycle}: acknowledge {self.cycle - self.access['start']} clocks after the request"
            )
            seen = (int(dut.cd_win_err.value), int(dut.cd_win_rdata.value))
            assert seen == self.access["expect"], (
                f"access {self.access['we']}@{self.access['addr']:#x}: got err {seen[0]} data {seen[1]:#010x}, "
                f"expected err {self.access['expect'][0]} data {self.access['expect'][1]:#010x}"
            )
            self.results.append(self.access)
            self.access = None
            self.idle_gap = self.rng.choice([0, 0, 1, 2])
        self.cycle += 1

    def enter_reset(self):
        """A reset clock: drop the access in progress and restart the bank model."""
        if not self.resets or self.resets[-1] != self.cycle - 1:
            self.epoch += 1
        self.resets.append(self.cycle)
        if self.access is not None:
            self.access.pop("expect", None)
        self.reset_banks()

    async def run_beats(self, beats, valid_ratio=1.0, token_at=None, lane=0):
        """Send beats with random bubbles; the token goes on beat token_at."""
        for index, beat in enumerate(beats):
            while self.rng.random() > valid_ratio:
                await self.step()
            sb = 0
            if index == token_at:
                sb = SB_TOK | (lane << 2)
            await self.step(beat, sb)

    async def idle(self, count):
        for _ in range(count):
            await self.step()

    async def drain(self):
        while self.queue or self.access is not None:
            await self.step()
        await self.idle(self.latency + 2)

    def coefficients_of(self, beat):
        """Bank contents seen by a beat when it loads the coefficient register."""
        load = beat["cycle"] + 4 * self.stages
        re = np.full(self.points, 1024, dtype=np.int64)
        im = np.zeros(self.points, dtype=np.int64)
        for visible, epoch, bank, index, wre, wim in self.writes:
            if epoch == beat["epoch"] and bank == beat["bank"] and visible <= load:
                re[index], im[index] = wre, wim
        return re, im

    def expected(self):
        """Outputs predicted by the bit-exact model, beats lost in a reset left out."""
        result = []
        epochs = sorted({b["epoch"] for b in self.beats})
        for epoch in epochs:
            beats = [b for b in self.beats if b["epoch"] == epoch]
            coefs = [self.coefficients_of(b) for b in beats]
            out = model.CdeqModel(self.p).run(
                np.stack([b["data"] for b in beats]),
                np.stack([c[0] for c in coefs]),
                np.stack([c[1] for c in coefs]),
            )
            for beat, data in zip(beats, out):
                leave = beat["cycle"] + self.latency
                lost = any(beat["cycle"] < r <= leave for r in self.resets)
                if not lost:
                    result.append({"cycle": leave, "data": data, "sb": beat["sb"], "beat": beat})
        return result

    def check_outputs(self):
        expected = self.expected()
        seen = {o["cycle"]: o for o in self.outputs}
        want = {e["cycle"]: e for e in expected}
        assert sorted(seen) == sorted(want), (
            f"output clocks differ: extra {sorted(set(seen) - set(want))[:5]}, "
            f"missing {sorted(set(want) - set(seen))[:5]}"
        )
        for cycle, entry in want.items():
            got = seen[cycle]
            assert got["sb"] == entry["sb"], f"clock {cycle}: sideband {got['sb']:#x}, expected {entry['sb']:#x}"
            if not np.array_equal(got["data"], entry["data"]):
                diff = np.argwhere(got["data"] != entry["data"])[0]
                raise AssertionError(
                    f"clock {cycle}: beat from clock {entry['beat']['cycle']} differs at component {diff[0]} "
                    f"lane {diff[1]}: {got['data'][tuple(diff)]} expected {entry['data'][tuple(diff)]}"
                )
        self.dut._log.info(f"{len(want)} output beats match the model")
        return expected


async def load_bank(h, bank, re, im):
    for index in range(h.points):
        h.write(bank, index, re[index], im[index], junk=h.rng.randrange(1 << 32))
    await h.drain()
    rejected = [a for a in h.results[-h.points :] if a["expect"][0]]
    assert not rejected, f"{len(rejected)} coefficient writes refused"


async def commit_switch(h, bank, beats, token_at, valid_ratio=1.0):
    """Arm a switch as ctl does: lock, token on one beat, then release."""
    h.pend = bank
    h.lock = 1
    await h.idle(2)
    await h.run_beats(beats, valid_ratio, token_at, lane=h.rng.randrange(h.p))
    await h.idle(h.latency + 2)
    h.lock = 0


@cocotb.test()
async def identity(dut):
    """Reset banks pass the samples through with rounding only."""
    h = Harness(dut, 1)
    await h.start()
    rng = np.random.default_rng(1)
    beats = random_beats(rng, 120, h.p, 400.0)
    beats[5] = 2047
    beats[6] = -2048
    await h.run_beats(beats, valid_ratio=0.7)
    await h.drain()
    expected = h.check_outputs()
    error = np.stack([e["data"] for e in expected]) - beats[: len(expected)]
    dut._log.info(f"identity: largest deviation from the input {np.max(np.abs(error))} LSB")
    assert np.max(np.abs(error)) <= 2 ** max(0, model.halvings(h.points) - 2) * 8


@cocotb.test()
async def overlap_save(dut):
    """A dispersion of 2P + 1 taps against the model, float overlap-save and direct convolution."""
    h = Harness(dut, 2)
    await h.start()
    rng = np.random.default_rng(2)
    taps = cd_taps(h.p)
    re, im, gain = quantized_set(taps, h.p)
    await load_bank(h, 1, re, im)
    warm = random_beats(rng, 4, h.p, 256.0)
    await commit_switch(h, 1, warm, token_at=0)
    beats = random_beats(rng, 200, h.p, 256.0)
    await h.run_beats(beats, valid_ratio=0.8)
    loud = random_beats(rng, 20, h.p, 1200.0)
    await h.run_beats(loud, valid_ratio=1.0)
    await h.drain()
    expected = h.check_outputs()

    # the loud beats reach the output saturation
    outputs = np.stack([e["data"] for e in expected])
    clipped = np.count_nonzero((outputs[-len(loud) :] == 2047) | (outputs[-len(loud) :] == -2048))
    dut._log.info(f"{clipped} output samples saturated in the loud beats")
    assert clipped > 0, "the loud beats never reached the output saturation"

    # accuracy against floating point on the quiet part
    got = outputs[len(warm) : len(warm) + len(beats)]
    stream = np.concatenate([warm, beats])
    coef = (re + 1j * im) / 1024.0
    float_out = model.float_overlap_save(stream, coef, h.p)
    direct = model.direct_convolution(stream, taps * gain, h.p)
    for pol in range(2):
        actual = got[:, 2 * pol] + 1j * got[:, 2 * pol + 1]
        reference = float_out[pol][len(warm) :]
        signal = np.mean(np.abs(reference) ** 2)
        noise = np.mean(np.abs(actual - reference) ** 2)
        snr = 10 * np.log10(signal / noise)
        dut._log.info(
            f"P={h.p} pol {pol}: error power {noise / 2:.3f} LSB^2 per component, SNR {snr:.1f} dB against float"
        )
        assert snr > MIN_SNR_DB, f"SNR {snr:.1f} dB against float overlap-save"
        linear = direct[pol][len(warm) :]
        agree = 10 * np.log10(signal / np.mean(np.abs(actual - linear) ** 2))
        dut._log.info(f"P={h.p} pol {pol}: SNR {agree:.1f} dB against the direct convolution of 2P + 1 taps")
        assert agree > MIN_SNR_DB, f"overlap-save differs from the direct convolution ({agree:.1f} dB)"


@cocotb.test()
async def bank_switch(dut):
    """A switch under traffic lands on the token beat, and no beat mixes banks."""
    h = Harness(dut, 3)
    await h.start()
    rng = np.random.default_rng(3)
    re0, im0, _ = quantized_set(cd_taps(h.p, spread=0.8), h.p)
    re1, im1, _ = quantized_set(np.conj(cd_taps(h.p, spread=0.5)), h.p)
    await load_bank(h, 1, re1, im1)
    await commit_switch(h, 1, random_beats(rng, 2, h.p, 256.0), token_at=1)
    await load_bank(h, 0, re0, im0)
    loaded = h.cycle
    targets = (0, 1, 0, 1)
    for target in targets:
        beats = random_beats(rng, 24, h.p, 256.0)
        await commit_switch(h, target, beats, token_at=h.rng.randrange(1, 20), valid_ratio=0.75)
    await h.drain()
    expected = h.check_outputs()

    # each beat equals the result of its own bank and differs from the other
    stream = np.stack([e["beat"]["data"] for e in expected])
    count = len(stream)
    candidates = [
        model.CdeqModel(h.p).run(stream, np.tile(re, (count, 1)), np.tile(im, (count, 1)))
        for re, im in ((re0, im0), (re1, im1))
    ]
    checked = 0
    for index, entry in enumerate(expected):
        if entry["beat"]["cycle"] < loaded:
            continue
        bank = entry["beat"]["bank"]
        assert np.array_equal(entry["data"], candidates[bank][index]), f"beat {index} not computed from bank {bank}"
        assert not np.array_equal(entry["data"], candidates[1 - bank][index]), f"beat {index} matches both banks"
        checked += 1

    # the token beat is the first beat of the new bank
    for position, entry in enumerate(expected):
        if entry["sb"] & SB_TOK:
            assert entry["beat"]["bank"] != expected[position - 1]["beat"]["bank"], "token beat kept the old bank"
    tokens = sum(1 for e in expected if e["sb"] & SB_TOK)
    assert tokens == len(targets) + 1
    dut._log.info(f"{checked} beats each used one whole bank across {len(targets)} switches under traffic")


@cocotb.test()
async def window(dut):
    """Reads, writes and refusals of both banks before, during and after a commit."""
    h = Harness(dut, 4)
    await h.start()
    rng = np.random.default_rng(4)
    n = h.points

    # reset contents and unused bits
    for bank in range(2):
        for index in range(n):
            h.read(bank, index)
    await h.drain()
    dut._log.info("reset contents read back as 1.0")

    # inactive bank takes writes, active bank refuses them
    values = rng.integers(-2048, 2048, (2, n))
    for index in range(n):
        h.write(1, index, values[0, index], values[1, index], junk=0xF000F000)
        h.write(0, index, 5, 5)
    for index in range(n):
        h.read(1, index)
        h.read(0, index)
    await h.drain()
    refused = sum(1 for a in h.results if a["we"] and a["expect"][0])
    assert refused == n, f"{refused} writes refused, expected {n}"

    # out-of-range indices and spare address bits
    for addr in (n, 511, 512 + n, 1023, 1 << 10, 1 << 11, (1 << 11) | 3):
        if (addr & 0x1FF) < n and addr < 1024:
            continue
        h.raw(0, addr)
        h.raw(1, addr, 0x123)
    await h.drain()
    dut._log.info("out-of-range accesses refused")

    # commit accepted: both banks locked, reads still allowed
    h.pend = 1
    h.lock = 1
    await h.idle(2)
    h.write(1, 0, 7, -7)
    h.write(0, 1, 7, -7)
    h.read(1, 0)
    h.read(0, 1)
    await h.drain()
    beats = random_beats(rng, 6, h.p, 256.0)
    await h.run_beats(beats, token_at=2)
    h.write(0, 2, 9, 9)
    h.write(1, 2, 9, 9)
    await h.drain()
    h.lock = 0
    await h.idle(2)

    # commit done: bank 1 is active, bank 0 is free
    h.write(0, 3, 11, -11)
    h.write(1, 3, 11, -11)
    h.read(0, 3)
    h.read(1, 3)
    await h.drain()

    # the multiply select keeps the old bank for 4L clocks after the token
    outcomes = []
    for pend, offset in ((0, -1), (1, 0), (0, 0), (1, -1)):
        h.pend = pend
        await h.step(beats[pend], SB_TOK)
        token = h.cycle - 1
        await h.idle(4 * h.stages - 1 + offset)
        h.write(1 - pend, 4 + len(outcomes), 13, 13)
        await h.step()
        assert h.access["start"] == token + 4 * h.stages + offset
        await h.drain()
        outcomes.append(h.results[-1]["expect"][0])
    assert outcomes == [1, 0, 0, 1], f"multiply select boundary gave {outcomes}"
    h.check_outputs()
    refused = sum(1 for a in h.results if a["expect"][0])
    dut._log.info(f"{len(h.results)} window accesses checked, {refused} refused")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic and during an access, then a beat and an access in the first clock."""
    h = Harness(dut, 5)
    await h.start()
    rng = np.random.default_rng(5)
    re, im, _ = quantized_set(cd_taps(h.p), h.p)
    await load_bank(h, 1, re, im)
    await commit_switch(h, 1, random_beats(rng, 3, h.p, 256.0), token_at=1)
    beats = random_beats(rng, 60, h.p, 256.0)
    await h.run_beats(beats[:20], valid_ratio=0.8)

    # reset with beats in flight and a write to bank 0 on its way
    h.write(0, 3, 100, 100)
    await h.step(beats[20])
    for index in range(3):
        await h.step(beats[21 + index], rst_n=0)
    dut._log.info("reset for 3 clocks in mid-traffic with a write in flight")

    # first clock after reset: a beat, and the held write is seen again
    await h.step(beats[24])
    await h.run_beats(beats[25:40], valid_ratio=0.8)
    await h.drain()
    retried = [a for a in h.results if a["addr"] == 3 and a["we"]]
    assert retried and retried[-1]["start"] == h.resets[-1] + 1, "request not seen in the first clock"
    assert retried[-1]["expect"][0] == 1, "bank 0 is active after reset, the write must be refused"

    # a read held through a reset, answered from the reset banks
    h.read(1, 2)
    await h.step(beats[40])
    for index in range(2):
        await h.step(beats[41 + index], rst_n=0)
    await h.step(beats[43])
    await h.run_beats(beats[44:], valid_ratio=0.8)
    await h.drain()
    h.read(0, 3)
    h.read(1, 0)
    await h.drain()
    reads = [a for a in h.results if not a["we"]]
    assert reads[-3]["start"] == h.resets[-1] + 1, "read not seen in the first clock after reset"
    assert all(a["expect"] == (0, coef_word(1024, 0)) for a in reads[-3:])
    h.check_outputs()
    dut._log.info("after each reset the banks read 1.0 and the output restarted from zero history")
