"""Testbench environment for zm_ctl alone: APB master, chain and windows."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from zmdv import ctl_model as cm
from zmdv.sim import params_from_env

CLOCK_NS = 2.5


def log(dut, text):
    """Print progress with the simulation time."""
    dut._log.info(text)


class ApbError(Exception):
    """A transfer ended with PSLVERR where none was expected."""


class ApbMaster:
    """APB4 requester, one transfer at a time, with idle gaps between them."""

    def __init__(self, dut, gap=0, seed=1):
        self.dut = dut
        self.gap = gap
        self.rng = random.Random(seed)
        self.busy = False
        self.last_wait = 0
        self.cycle_source = None
        self.ready_cycle = None
        self.max_wait = 1000
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0
        dut.pprot.value = 0

    async def transfer(self, addr, write, data=0, strb=0xF, first_edge=True):
        """Run one transfer; return (prdata, pslverr, wait clocks)."""
        dut = self.dut
        assert not self.busy, "overlapping APB transfers in the testbench"
        self.busy = True
        if first_edge:
            await RisingEdge(dut.clk)
        for _ in range(self.rng.randint(0, self.gap)):
            await RisingEdge(dut.clk)
        # setup phase
        dut.paddr.value = addr
        dut.pwrite.value = 1 if write else 0
        dut.pwdata.value = data if write else self.rng.getrandbits(32)
        dut.pstrb.value = strb if write else 0
        dut.pprot.value = self.rng.randint(0, 7)
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        # access phase until pready
        dut.penable.value = 1
        waits = 0
        while waits < self.max_wait:
            await ReadOnly()
            if int(dut.pready.value):
                rdata = int(dut.prdata.value)
                err = int(dut.pslverr.value)
                if self.cycle_source is not None:
                    self.ready_cycle = self.cycle_source.cycle
                break
            waits += 1
            await RisingEdge(dut.clk)
        else:
            raise AssertionError(f"no pready for {addr:#06x} in {self.max_wait} clocks")
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        self.busy = False
        self.last_wait = waits
        return rdata, err, waits

    async def read(self, addr, expect_err=False):
        rdata, err, _ = await self.transfer(addr, False)
        if bool(err) != expect_err:
            raise ApbError(f"read {addr:#06x}: pslverr={err}, expected {int(expect_err)}")
        return rdata

    async def write(self, addr, data, strb=0xF, expect_err=False):
        _, err, _ = await self.transfer(addr, True, data, strb)
        if bool(err) != expect_err:
            raise ApbError(
                f"write {addr:#06x}={data:#010x} strb={strb:#x}: pslverr={err}, "
                f"expected {int(expect_err)}"
            )
        return err

    async def try_write(self, addr, data, strb=0xF):
        _, err, _ = await self.transfer(addr, True, data, strb)
        return err


class Chain:
    """Beat-accurate stand-in for ingress to demap around ctl.

    Every ADC beat reaches the mimo output, the sync output and the demap
    output after fixed clock latencies, and the sync counter numbers the
    beats leaving sync, so the position of every beat is known here
    independently of the design.
    """

    def __init__(self, dut, params, lat_mimo=30, lat_sync=37, lat_demap=20, valid_prob=1.0,
                 seed=1, start_pos=0):
        self.dut = dut
        self.p = params["P"]
        self.beats_sf = cm.beats_per_superframe(self.p)
        self.lat_mimo = lat_mimo
        self.lat_sync = lat_sync
        self.lat_demap = lat_demap
        self.valid_prob = valid_prob
        self.rng = random.Random(seed)
        self.history = collections.deque([(0, 0, -1)] * (lat_sync + lat_demap + 2),
                                          maxlen=lat_sync + lat_demap + 2)
        self.pos_of_cycle = {}
        self.pos = start_pos
        self.rebase_to = None
        self.rebase_at = None
        self.rebase_hit = False
        self.move_token = False
        self.hold_low = False
        self.slip_next = False
        self.tokens = []
        self.token_moved_seen = []
        self.cycle = 0
        self.adc_beats = 0
        self.sy_beats = 0
        self.tok_cycles = []
        self.running = True
        self.shift = 0
        for name in ("adc_valid", "mi_valid", "sy_valid", "dm_tok"):
            getattr(dut, name).value = 0
        dut.mi_tag.value = 0
        dut.sy_tag.value = 0
        dut.mi_shift.value = 0

    def reset(self):
        """Empty the pipeline, as a hardware reset does."""
        self.history = collections.deque([(0, 0, -1)] * self.history.maxlen,
                                         maxlen=self.history.maxlen)

    def first_beat_from(self, cycle):
        """Sync position of the first ADC beat presented at or after a clock."""
        later = [c for c in self.pos_of_cycle if c >= cycle]
        return self.pos_of_cycle[min(later)] if later else None

    def tag(self, pos, tok, moved=False, slip=False):
        sf = (pos // self.beats_sf) & 0xFFFF
        beat = pos % self.beats_sf
        value = (tok << cm.TAG_TOK) | (int(moved) << cm.TAG_MOVED) | (int(slip) << cm.TAG_SLIP)
        value |= sf << cm.TAG_SF
        value |= beat << cm.TAG_BEAT
        if beat == 0:
            value |= 1 << cm.TAG_SOF
        return value

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            self.cycle += 1
            hist = list(self.history)
            # the chain behind ctl is in reset too, so it holds no beat
            if not int(dut.rst_n.value):
                self.reset()
            valid = 0 if self.hold_low else int(self.rng.random() < self.valid_prob)
            if not int(dut.rst_n.value):
                valid = 0
            dut.adc_valid.value = valid
            dut.mi_shift.value = self.shift
            # mimo output
            mv, mtok, _ = hist[-self.lat_mimo]
            moved = bool(mtok and self.move_token)
            dut.mi_valid.value = mv
            dut.mi_tag.value = (mtok << cm.TAG_TOK) | (int(moved) << cm.TAG_MOVED)
            # sync output
            sv, stok, scycle = hist[-self.lat_sync]
            # rebase on the clock in which a chosen ADC beat enters
            if self.rebase_at is not None and valid and sv:
                ahead = sum(v for v, _, _ in hist[-(self.lat_sync - 1):])
                if self.pos + 1 + ahead == self.rebase_at[0]:
                    self.rebase_to = self.rebase_at[1]
                    self.rebase_at = None
                    self.rebase_hit = True
            dut.sy_valid.value = sv
            dut.sy_rebase.value = 0
            if sv:
                if self.rebase_to is not None:
                    self.pos = self.rebase_to
                    self.rebase_to = None
                    dut.sy_rebase.value = 1
                dut.sy_tag.value = self.tag(self.pos, stok, moved=False, slip=self.slip_next)
                self.slip_next = False
                self.pos_of_cycle[scycle] = self.pos
                if stok:
                    self.tokens.append(self.pos)
                self.pos += 1
                self.sy_beats += 1
            else:
                dut.sy_tag.value = self.tag(self.pos, 0)
            # demap output
            _, dtok, _ = hist[-(self.lat_sync + self.lat_demap)]
            dut.dm_tok.value = dtok
            await ReadOnly()
            # cm_tok marks the ADC beat of the clock before
            tok = int(dut.cm_tok.value)
            if tok:
                last_valid, _, last_cycle = self.history[-1]
                assert last_valid, "cm_tok without adc_valid in the clock before"
                self.tok_cycles.append(last_cycle)
                self.history[-1] = (last_valid, 1, last_cycle)
            self.adc_beats += valid
            self.history.append((valid, 0, self.cycle))


class Windows:
    """Unit window responders with random acknowledge delays."""

    def __init__(self, dut, max_delay=4, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.max_delay = max_delay
        self.mem = {"cd": {}, "ad": {}, "mo": {}}
        self.refuse = {"cd": False, "ad": False, "mo": False}
        self.lock_refuse_cd = True
        self.log = []
        self.running = True
        self.stall = False
        for unit in self.mem:
            getattr(dut, f"{unit}_win_ack").value = 0
            getattr(dut, f"{unit}_win_rdata").value = 0
            getattr(dut, f"{unit}_win_err").value = 0

    async def run(self):
        dut = self.dut
        waiting = {unit: None for unit in self.mem}
        while self.running:
            await RisingEdge(dut.clk)
            for unit in self.mem:
                ack = getattr(dut, f"{unit}_win_ack")
                ack.value = 0
                getattr(dut, f"{unit}_win_err").value = 0
                getattr(dut, f"{unit}_win_rdata").value = 0
                if waiting[unit] is not None and not self.stall:
                    waiting[unit]["delay"] -= 1
                    if waiting[unit]["delay"] <= 0:
                        req = waiting[unit]
                        waiting[unit] = None
                        err = self.refuse[unit] or (
                            unit == "cd" and req["we"] and req["lock"] and self.lock_refuse_cd
                        )
                        rdata = 0
                        if req["we"] and not err:
                            self.mem[unit][req["addr"]] = req["wdata"]
                        elif not req["we"] and not err:
                            rdata = self.mem[unit].get(req["addr"], req["addr"] ^ 0x5A5A0000)
                        self.log.append((unit, req["we"], req["addr"], req["wdata"], err))
                        ack.value = 1
                        getattr(dut, f"{unit}_win_err").value = int(err)
                        getattr(dut, f"{unit}_win_rdata").value = rdata
            await ReadOnly()
            for unit in self.mem:
                # a unit in reset forgets its request, as ctl does
                if not int(dut.rst_n.value) or not int(getattr(dut, f"{unit}_win_req").value):
                    waiting[unit] = None
                if waiting[unit] is None and int(getattr(dut, f"{unit}_win_req").value) and \
                        not int(getattr(dut, f"{unit}_win_ack").value):
                    waiting[unit] = {
                        "delay": self.rng.randint(1, self.max_delay),
                        "we": int(getattr(dut, f"{unit}_win_we").value),
                        "addr": int(getattr(dut, f"{unit}_win_addr").value),
                        "wdata": int(getattr(dut, f"{unit}_win_wdata").value),
                        "lock": int(dut.cm_bank_lock.value),
                    }

    def clear(self):
        self.log.clear()


STATUS_INPUTS_1 = (
    "tr_lock", "ad_converged", "ad_singular", "ad_reseed_done", "sy_found", "sy_frame_ok",
    "sy_frame_miss", "sy_rebase", "fo_coarse_done", "fo_lock", "cp_lock", "cp_uncorrectable",
    "mo_los", "mo_watchdog", "mo_lol",
)
STATUS_INPUTS_W = (
    "ig_power_x", "ig_power_y", "ig_clip_x", "ig_clip_y", "tr_slip_count", "tr_status",
    "synth_freq", "ad_status", "ad_err", "ad_centroid", "sy_status", "sy_misses", "fo_freq", "cp_status",
    "dm_sigma_x", "dm_sigma_y", "mo_status", "mo_regs",
)


def status_values(seed):
    """Distinct values for the read-only status inputs."""
    rng = random.Random(seed)
    values = {}
    for name in STATUS_INPUTS_W:
        width = 16 if name in ("ig_clip_x", "ig_clip_y", "tr_slip_count") else 32
        if name == "synth_freq":
            width = cm.SYNTH_W
        if name == "mo_regs":
            width = 32 * len(cm.MON_RO_WORDS)
        values[name] = rng.getrandbits(width)
    # keep the sequencer inputs of mo_status quiet, with an EVM result taken
    values["mo_status"] &= ~((1 << cm.MON_ST_LOL_MISS) | (1 << cm.MON_ST_LOL_SLIP) |
                             (1 << cm.MON_ST_CAPTURE))
    values["mo_status"] |= 1 << cm.MON_ST_EVM_VALID
    return values


class Env:
    """Everything a zm_ctl test needs, started together."""

    def __init__(self, dut, seed=1, chain_kwargs=None, window_delay=4, apb_gap=0):
        self.dut = dut
        self.params = params_from_env()
        self.seed = seed
        self.apb = ApbMaster(dut, gap=apb_gap, seed=seed)
        self.chain = Chain(dut, self.params, seed=seed, **(chain_kwargs or {}))
        self.windows = Windows(dut, max_delay=window_delay, seed=seed)
        self.apb.cycle_source = self.chain
        self.status = status_values(seed)
        for name in STATUS_INPUTS_1:
            getattr(dut, name).value = 0
        for name, value in self.status.items():
            getattr(dut, name).value = value

    async def start(self, reset_clocks=5):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        for _ in range(reset_clocks):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.pready.value) == 0, "pready high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.chain.run())
        cocotb.start_soon(self.windows.run())

    def set(self, **levels):
        for name, value in levels.items():
            getattr(self.dut, name).value = value

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def pulse(self, name):
        """Drive a one-clock pulse on a status input."""
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    def state(self):
        return int(self.dut.seq_state.value)

    async def wait_state(self, state, limit=100000):
        """Wait for a sequencer state; return at the falling edge of its first clock."""
        for count in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.seq_state.value) == state:
                await FallingEdge(self.dut.clk)
                return count
        raise AssertionError(f"state {cm.STATE_NAMES[state]} not reached in {limit} clocks, "
                             f"at {cm.STATE_NAMES.get(self.state(), self.state())}")


async def acquire(env, fmt_16qam=False, limit=5000):
    """Drive every unit status good and wait for LOCKED."""
    env.set(mo_los=0, mo_watchdog=0, mo_lol=0, tr_lock=1, ad_converged=1, sy_found=1,
            fo_coarse_done=1, fo_lock=1, cp_lock=1)
    await env.wait_state(cm.LOCKED, limit)
