"""APB tests of zm_ctl: reset values, access types, strobes, ranges, windows, reset."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv import ctl_model as cm
from zmdv.ctl_env import Env, acquire, log

REGS_VH = Path(__file__).resolve().parents[3] / "rtl" / "include" / "zm_regs.vh"


def unit_reset(name, p):
    """Reset value that a unit section gives for its own control register, in a build with P = p."""
    text = REGS_VH.read_text()
    for key in (f"ZM_RST_{name}_P{p}", f"ZM_RST_{name}"):
        match = re.search(rf"localparam {key}\s*=\s*32'h([0-9A-Fa-f_]+);", text)
        if match:
            return int(match.group(1).replace("_", ""), 16)
    raise AssertionError(f"no reset value for {name}")


def reset_value(reg, params):
    if reg.name in cm.UNIT_DEFINED_RESET:
        return unit_reset(reg.name, params["P"])
    return reg.reset_value(params)


def status_word(env, reg):
    return cm.STATUS_SOURCES[reg.name](env.status)


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value or the live input it shows."""
    env = Env(dut, seed=11)
    env.chain.hold_low = True
    await env.start()
    for reg in cm.REGS:
        if reg.access in ("RW", "RC", "W1C", "CMD") or reg.name in ("ID", "BUILD"):
            if reg.name == "CTRL":
                continue
            value = await env.apb.read(reg.addr)
            expect = reset_value(reg, env.params)
            assert value == expect, f"{reg.name}: read {value:#010x}, reset {expect:#010x}"
        elif reg.name in cm.STATUS_SOURCES:
            value = await env.apb.read(reg.addr)
            expect = status_word(env, reg)
            assert value == expect, f"{reg.name}: read {value:#010x}, input {expect:#010x}"
        elif reg.access == "WO":
            assert await env.apb.read(reg.addr) == 0, f"{reg.name} reads non-zero"
    ctrl = await env.apb.read(cm.BY_NAME["CTRL"].addr)
    assert ctrl == 0x1, f"CTRL reset {ctrl:#x}"
    status = await env.apb.read(cm.BY_NAME["COMMIT_STATUS"].addr)
    assert status == 0, f"COMMIT_STATUS after reset {status:#x}"
    assert int(dut.irq.value) == 0
    log(dut, f"checked {len(cm.REGS)} registers after reset")


@cocotb.test()
async def access_types(dut):
    """Read-write registers keep their held bits; read-only ones refuse writes."""
    env = Env(dut, seed=12)
    env.chain.hold_low = True
    await env.start()
    rng = random.Random(12)
    await env.apb.write(cm.BY_NAME["CTRL"].addr, 0)
    for reg in cm.REGS:
        before = await env.apb.read(reg.addr)
        if reg.access == "RW" and reg.check is None and reg.name != "CTRL":
            for _ in range(4):
                value = rng.getrandbits(32)
                await env.apb.write(reg.addr, value)
                got = await env.apb.read(reg.addr)
                assert got == value & reg.held, f"{reg.name}: wrote {value:#x} read {got:#x}"
        elif reg.access == "RW" and reg.check is not None:
            for value in cm.legal_values(reg.name, env.params):
                await env.apb.write(reg.addr, value)
                got = await env.apb.read(reg.addr)
                assert got == value, f"{reg.name}: wrote {value:#x} read {got:#x}"
        elif reg.access in ("RO", "RC"):
            await env.apb.write(reg.addr, rng.getrandbits(32), expect_err=True)
            after = await env.apb.read(reg.addr)
            if reg.access == "RC" or reg.name in ("ID", "BUILD"):
                assert after == before, f"{reg.name} changed by a refused write"
        log(dut, f"{reg.name} ({reg.access}) checked")

    # write one to clear on the interrupt status, enable kept apart
    await env.apb.write(cm.BY_NAME["IRQ_ENABLE"].addr, 0)
    assert await env.apb.read(cm.BY_NAME["IRQ_STATUS"].addr) == 0
    await env.apb.write(cm.BY_NAME["COMMIT"].addr, 5)
    await env.apb.write(cm.BY_NAME["COMMIT"].addr, 6, expect_err=True)
    status = await env.apb.read(cm.BY_NAME["IRQ_STATUS"].addr)
    assert status & (1 << cm.IRQ_COMMIT_REFUSE), f"refuse not flagged {status:#x}"
    await env.apb.write(cm.BY_NAME["IRQ_STATUS"].addr, ~(1 << cm.IRQ_COMMIT_REFUSE) & 0xFFFFFFFF)
    assert await env.apb.read(cm.BY_NAME["IRQ_STATUS"].addr) & (1 << cm.IRQ_COMMIT_REFUSE)
    # a clear needs the strobe of its byte lane
    bit = 1 << cm.IRQ_COMMIT_REFUSE
    await env.apb.write(cm.BY_NAME["IRQ_STATUS"].addr, bit, strb=0xD)
    assert await env.apb.read(cm.BY_NAME["IRQ_STATUS"].addr) & bit
    await env.apb.write(cm.BY_NAME["IRQ_STATUS"].addr, bit, strb=0x2)
    assert await env.apb.read(cm.BY_NAME["IRQ_STATUS"].addr) & bit == 0

    # the level interrupt follows status and enable
    await env.apb.write(cm.BY_NAME["COMMIT"].addr, 7, expect_err=True)
    assert int(dut.irq.value) == 0, "irq high with every source disabled"
    await env.apb.write(cm.BY_NAME["IRQ_ENABLE"].addr, 1 << cm.IRQ_COMMIT_REFUSE)
    await env.clocks(2)
    assert int(dut.irq.value) == 1, "irq low with an enabled source set"
    await env.apb.write(cm.BY_NAME["IRQ_STATUS"].addr, 1 << cm.IRQ_COMMIT_REFUSE)
    await env.clocks(2)
    assert int(dut.irq.value) == 0, "irq high after the status was cleared"

    # cancel an armed commit, and read the write-only register as zero
    await env.apb.write(cm.BY_NAME["COMMIT_CANCEL"].addr, 1)
    assert await env.apb.read(cm.BY_NAME["COMMIT_CANCEL"].addr) == 0
    status = await env.apb.read(cm.BY_NAME["COMMIT_STATUS"].addr)
    assert status & (1 << cm.CS_CANCELLED), f"cancel not flagged {status:#x}"


@cocotb.test()
async def byte_strobes(dut):
    """PSTRB selects the byte lanes that a register write changes."""
    env = Env(dut, seed=13)
    env.chain.hold_low = True
    await env.start()
    rng = random.Random(13)
    plain = [reg for reg in cm.REGS if reg.access == "RW" and reg.check is None]
    for reg in plain:
        old = await env.apb.read(reg.addr)
        for _ in range(6):
            data = rng.getrandbits(32)
            strb = rng.randint(0, 15)
            await env.apb.write(reg.addr, data, strb)
            expect = cm.merge(old, data, strb) & reg.held
            got = await env.apb.read(reg.addr)
            assert got == expect, (
                f"{reg.name}: old {old:#x} data {data:#x} strb {strb:#x} read {got:#x}"
            )
            old = got
    # a range check applies to the merged word
    mu = cm.BY_NAME["SH_MU"].addr
    await env.apb.write(mu, 0x1111)
    await env.apb.write(mu, 0xFFFFFF22, strb=0x1)
    assert await env.apb.read(mu) == 0x1122
    await env.apb.write(mu, 0x00000000, strb=0x2, expect_err=True)
    await env.apb.write(mu, 0x00FF0000, strb=0x4, expect_err=True)
    assert await env.apb.read(mu) == 0x1122
    await env.apb.write(mu, 0x00000000, strb=0x0)
    assert await env.apb.read(mu) == 0x1122
    log(dut, f"strobes checked on {len(plain)} registers")


@cocotb.test()
async def unmapped(dut):
    """Unmapped addresses answer PSLVERR with zero data and change nothing."""
    env = Env(dut, seed=14)
    env.chain.hold_low = True
    await env.start()
    rng = random.Random(14)
    holes = [0x0020, 0x003C, 0x0050, 0x009C, 0x00FC, 0x011C, 0x0154, 0x0274, 0x025C,
             0x0FFC, 0x3000, 0x3FFC, 0x8000, 0xFFFC]
    holes += [rng.randrange(0x0300, 0x1000, 4) for _ in range(8)]
    for addr in holes:
        assert cm.is_unmapped(addr), f"{addr:#x} is mapped in the model"
        rdata, err, _ = await env.apb.transfer(addr, False)
        assert err == 1 and rdata == 0, f"read {addr:#x}: err {err} data {rdata:#x}"
        _, err, _ = await env.apb.transfer(addr, True, rng.getrandbits(32))
        assert err == 1, f"write {addr:#x} accepted"
    assert not env.windows.log, "an unmapped access reached a window"
    for reg in cm.REGS:
        if reg.access in ("RW", "RC"):
            value = await env.apb.read(reg.addr)
            assert value == reset_value(reg, env.params), f"{reg.name} changed"
    log(dut, f"{len(holes)} unmapped addresses refused")


@cocotb.test()
async def out_of_range(dut):
    """Field values beyond their range or the build maximum are refused."""
    env = Env(dut, seed=15)
    env.chain.hold_low = True
    await env.start()
    checked = [reg for reg in cm.REGS if reg.check is not None]
    for reg in checked:
        for good in cm.legal_values(reg.name, env.params):
            await env.apb.write(reg.addr, good)
            for bad in cm.illegal_values(reg.name, env.params):
                assert not reg.legal(bad, env.params)
                await env.apb.write(reg.addr, bad, expect_err=True)
                got = await env.apb.read(reg.addr)
                assert got == good, f"{reg.name}: refused {bad:#x} but reads {got:#x}"
        log(dut, f"{reg.name}: ranges checked")
    # the build maximum itself is legal
    await env.apb.write(cm.BY_NAME["SH_TAPS"].addr, env.params["NTAPS"])
    await env.apb.write(cm.BY_NAME["SH_NPHASE"].addr, env.params["NPHASES"])


@cocotb.test()
async def windows(dut):
    """Window accesses wait for the unit, carry its data and return its refusal."""
    env = Env(dut, seed=16, window_delay=6)
    env.chain.hold_low = True
    await env.start()
    rng = random.Random(16)
    expect = {unit: {} for unit in cm.WINDOWS}
    for count in range(60):
        unit = rng.choice(list(cm.WINDOWS))
        base, size = cm.WINDOWS[unit]
        addr = base + 4 * rng.randrange(size // 4)
        index = (addr - base) >> 2
        env.windows.refuse[unit] = rng.random() < 0.2
        if rng.random() < 0.5:
            data = rng.getrandbits(32)
            _, err, waits = await env.apb.transfer(addr, True, data)
            assert err == int(env.windows.refuse[unit]), f"write {addr:#x} err {err}"
            if not err:
                expect[unit][index] = data
            last = env.windows.log[-1]
            assert last[:4] == (unit, 1, index, data), f"forwarded {last}, wanted {unit} {index}"
        else:
            rdata, err, waits = await env.apb.transfer(addr, False)
            assert err == int(env.windows.refuse[unit])
            if not err:
                want = expect[unit].get(index, index ^ 0x5A5A0000)
                assert rdata == want, f"read {addr:#x}: {rdata:#x}, wanted {want:#x}"
            else:
                assert rdata == 0
        assert waits >= 3, f"window access answered after {waits} waits"
    env.windows.refuse = {unit: False for unit in cm.WINDOWS}

    # a partial write is refused without reaching the unit
    env.windows.clear()
    for strb in (0x1, 0x3, 0x7, 0xE, 0x0):
        await env.apb.write(cm.WINDOWS["cd"][0] + 8, 0x12345678, strb=strb, expect_err=True)
    assert not env.windows.log, "a partial window write was forwarded"

    # pready stays low however long the unit takes
    env.windows.stall = True
    task = cocotb.start_soon(env.apb.transfer(cm.WINDOWS["mo"][0] + 4, False))
    for _ in range(50):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready while the window waits"
    env.windows.stall = False
    await task
    log(dut, "window forwarding checked")


async def _wait_ready(dut, limit=100):
    """Wait for pready of a transfer driven by hand; return the wait clocks."""
    for waits in range(limit):
        await ReadOnly()
        if int(dut.pready.value):
            return waits
        await RisingEdge(dut.clk)
    raise AssertionError(f"no pready in {limit} clocks")


async def _reset_pulse(dut, clocks):
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(clocks):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready in reset"
        assert int(dut.cd_win_req.value) == 0 and int(dut.mo_win_req.value) == 0
        assert int(dut.cm_tok.value) == 0, "token in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during a window wait and a commit, then access in the first clock after it."""
    env = Env(dut, seed=17, chain_kwargs={"valid_prob": 0.7})
    await env.start()
    params = env.params
    await env.apb.write(cm.BY_NAME["SH_TAPS"].addr, 7)
    await env.apb.write(cm.BY_NAME["IRQ_ENABLE"].addr, cm.IRQ_MASK)
    await env.apb.write(cm.BY_NAME["COMMIT"].addr, 2)

    # reset while a window read waits on the unit
    env.windows.stall = True
    dut.paddr.value = cm.WINDOWS["cd"][0]
    dut.pwrite.value = 0
    dut.pstrb.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for _ in range(6):
        await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.cd_win_req.value) == 1, "window request not raised"
    env.chain.reset()
    await _reset_pulse(dut, 4)
    env.windows.stall = False

    # the held access phase is answered once reset ends
    waits = await _wait_ready(dut)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    log(dut, f"access held over reset answered after {waits} clocks")

    # everything is back at its reset value
    for reg in cm.REGS:
        if reg.access in ("RW", "RC", "W1C"):
            value = await env.apb.read(reg.addr)
            assert value == reset_value(reg, params), f"{reg.name} survived reset"
    assert await env.apb.read(cm.BY_NAME["COMMIT_STATUS"].addr) == 0
    assert int(dut.cm_bank_lock.value) == 0

    # a register access whose setup phase is the first clock after reset
    await _reset_pulse(dut, 3)
    dut.paddr.value = cm.BY_NAME["SH_MU"].addr
    dut.pwrite.value = 1
    dut.pwdata.value = 0x1234
    dut.pstrb.value = 0xF
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await _wait_ready(dut)
    assert int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    assert await env.apb.read(cm.BY_NAME["SH_MU"].addr) == 0x1234

    # psel already high while reset is released
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.paddr.value = cm.BY_NAME["ID"].addr
    dut.pwrite.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.pready.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await _wait_ready(dut)
    assert int(dut.prdata.value) == cm.ID_VALUE
    assert int(dut.pslverr.value) == 0
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    log(dut, "reset in mid-traffic checked")


class CommandWatch:
    """Count the clocks with a capture command, a sequencer clear or irq low, from a start clock on."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.commands = []
        self.clears = []
        self.irq_low = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.clock += 1
            command = int(dut.cfg_mon_cap_cmd.value)
            if command:
                self.commands.append((self.clock, command))
            if int(dut.seq_clear.value):
                self.clears.append(self.clock)
            if not int(dut.irq.value):
                self.irq_low.append(self.clock)

    def since(self, mark):
        return ([c for c in self.commands if c[0] > mark], [c for c in self.clears if c > mark],
                [c for c in self.irq_low if c > mark])


@cocotb.test()
async def strobe_zero_writes(dut):
    """Register writes with pstrb zero change nothing, and their PSLVERR follows the address and state alone.

    The run starts from the random initial values of its simulator seed,
    with the bound checkers on, so a checker that reads an undriven net
    stops it on some seeds.
    """
    env = Env(dut, seed=18)
    await env.start()
    rng = random.Random(18)
    watch = CommandWatch(dut)
    addr = {reg.name: reg.addr for reg in cm.REGS}
    await env.apb.write(addr["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    await env.apb.write(addr["IRQ_STATUS"], cm.IRQ_MASK)
    cause = await env.apb.read(addr["CAUSE"])
    ctrl = await env.apb.read(addr["CTRL"])
    log(dut, f"locked, CAUSE {cause:#010x}, CTRL {ctrl:#x}")

    # restart and sequencer disable without strobes
    mark = watch.clock
    for data in (ctrl | 1 << 2, 0, 0xFFFFFFFF):
        await env.apb.write(addr["CTRL"], data, strb=0)
    await env.clocks(8)
    assert await env.apb.read(addr["CTRL"]) == ctrl, "CTRL changed by a write without strobes"
    assert await env.apb.read(addr["CAUSE"]) == cause, "a write without strobes recorded a restart"
    assert env.state() == cm.LOCKED, f"left LOCKED for {cm.STATE_NAMES.get(env.state())}"
    commands, clears, _ = watch.since(mark)
    assert not clears, f"seq_clear at clocks {clears}"
    log(dut, "CTRL written three times without strobes")

    # capture commands without strobes, then one with them
    mark = watch.clock
    for data in (1, 2, 4, 7, 0xFFFFFFFF):
        await env.apb.write(addr["MON_CAP_CMD"], data, strb=0)
    await env.clocks(4)
    commands, _, _ = watch.since(mark)
    assert not commands, f"capture commands {commands} from writes without strobes"
    mark = watch.clock
    await env.apb.write(addr["MON_CAP_CMD"], 1)
    await env.clocks(4)
    commands, _, _ = watch.since(mark)
    assert [c for _, c in commands] == [1], f"an ARM write gave capture commands {commands}, expected one ARM"
    log(dut, "MON_CAP_CMD written five times without strobes, then ARM once")

    # every read-write register keeps its value, every read-only one answers PSLVERR
    changed = 0
    for reg in cm.REGS:
        if reg.access == "RW" and reg.name != "CTRL":
            before = await env.apb.read(reg.addr)
            await env.apb.write(reg.addr, ~before & 0xFFFFFFFF, strb=0)
            after = await env.apb.read(reg.addr)
            assert after == before, f"{reg.name}: {before:#x} became {after:#x}"
            changed += 1
        elif reg.access in ("RO", "RC"):
            await env.apb.write(reg.addr, rng.getrandbits(32), strb=0, expect_err=True)
    log(dut, f"{changed} read-write registers written without strobes")

    # a commit request without strobes, idle and then armed
    idle = await env.apb.read(addr["COMMIT_STATUS"])
    await env.apb.write(addr["COMMIT"], rng.getrandbits(32), strb=0)
    assert await env.apb.read(addr["COMMIT_STATUS"]) == idle, "a COMMIT write without strobes armed a commit"
    assert int(dut.cm_bank_lock.value) == 0, "bank lock after a COMMIT write without strobes"
    sf = (await env.apb.read(addr["FRAME"])) & 0xFFFF
    target = (sf + 64) & 0xFFFF
    await env.apb.write(addr["COMMIT"], target)
    armed = await env.apb.read(addr["COMMIT_STATUS"])
    assert armed & 0xFF == 1 << cm.CS_ARMED, f"COMMIT_STATUS {armed:#x} after a commit request"
    await env.apb.write(addr["COMMIT"], (target + 1) & 0xFFFF, strb=0, expect_err=True)
    await env.apb.write(addr["COMMIT_CANCEL"], 1, strb=0)
    status = await env.apb.read(addr["COMMIT_STATUS"])
    assert status == armed, f"COMMIT_STATUS {status:#x} after writes without strobes, {armed:#x} before"
    irq_status = await env.apb.read(addr["IRQ_STATUS"])
    assert irq_status == 0, f"IRQ_STATUS {irq_status:#x} after writes without strobes"
    log(dut, f"COMMIT and COMMIT_CANCEL written without strobes, COMMIT_STATUS {status:#x}")

    # a refusal flag survives a clear without strobes
    await env.apb.write(addr["COMMIT"], (target + 2) & 0xFFFF, expect_err=True)
    irq_status = await env.apb.read(addr["IRQ_STATUS"])
    assert irq_status == 1 << cm.IRQ_COMMIT_REFUSE, f"IRQ_STATUS {irq_status:#x} after a refused commit"
    mark = watch.clock
    await env.apb.write(addr["IRQ_STATUS"], cm.IRQ_MASK, strb=0)
    await env.clocks(4)
    assert await env.apb.read(addr["IRQ_STATUS"]) == irq_status, "IRQ_STATUS cleared without strobes"
    _, _, low = watch.since(mark)
    assert not low, f"irq low at clocks {low[:4]} with the refusal flag set"
    await env.apb.write(addr["IRQ_STATUS"], cm.IRQ_MASK)
    assert await env.apb.read(addr["IRQ_STATUS"]) == 0, "IRQ_STATUS not cleared by a write with strobes"

    # the armed commit is cancelled with strobes
    await env.apb.write(addr["COMMIT_CANCEL"], 1)
    status = await env.apb.read(addr["COMMIT_STATUS"])
    assert status & (1 << cm.CS_ARMED) == 0 and status >> cm.CS_CANCELLED & 1, \
        f"COMMIT_STATUS {status:#x} after a cancel"
    assert await env.apb.read(addr["CAUSE"]) == cause, "a restart during the writes without strobes"
    log(dut, "writes without strobes checked")
