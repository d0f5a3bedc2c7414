"""Acquisition sequencer tests of zm_ctl: path, timeouts, watchdog, recovery, reset."""

import itertools
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv import ctl_model as cm
from zmdv.ctl_env import Env, acquire, log

REG = {name: reg.addr for name, reg in cm.BY_NAME.items()}

# status levels that let each state pass, in order
PASS_LEVELS = {
    cm.WAIT: {"mo_los": 0, "mo_watchdog": 0},
    cm.CMA: {"tr_lock": 1, "ad_converged": 1},
    cm.FRAME: {"sy_found": 1},
    cm.FOE: {"fo_coarse_done": 1, "fo_lock": 1},
    cm.CPR: {"cp_lock": 1},
    cm.RDE: {},
    cm.DD: {},
}
ALL_LOW = {"tr_lock": 0, "ad_converged": 0, "sy_found": 0, "fo_coarse_done": 0, "fo_lock": 0,
           "cp_lock": 0, "mo_los": 0, "mo_watchdog": 0, "mo_lol": 0}


class Monitor:
    """Record every clock of seq_state, seq_clear and seq_reseed."""

    def __init__(self, env):
        self.env = env
        self.trace = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.trace.append((self.env.chain.cycle, int(dut.seq_state.value),
                               int(dut.seq_clear.value), int(dut.seq_reseed.value)))

    def mark(self):
        return len(self.trace)

    def states_since(self, mark):
        path = []
        for _, state, _, _ in self.trace[mark:]:
            if not path or path[-1] != state:
                path.append(state)
        return path

    def entry(self, mark, state):
        """Clock at which state was entered after mark."""
        for index in range(max(mark, 1), len(self.trace)):
            if self.trace[index][1] == state and self.trace[index - 1][1] != state:
                return index
        raise AssertionError(f"{cm.STATE_NAMES[state]} not entered")

    def clears_since(self, mark):
        return [i for i in range(mark, len(self.trace)) if self.trace[i][2]]

    def reseeds_since(self, mark):
        return [i for i in range(mark, len(self.trace)) if self.trace[i][3]]


def names(path):
    return "->".join(cm.STATE_NAMES[s] for s in path)


async def cause(env):
    value = await env.apb.read(REG["CAUSE"])
    return value & 0xF, value >> 4 & 0xF, value >> 16


async def go_to(env, state, limit=20000):
    """Let every state before state pass and hold state itself."""
    levels = dict(ALL_LOW)
    for earlier in (cm.WAIT, cm.CMA, cm.FRAME, cm.FOE, cm.CPR):
        if earlier == state:
            break
        levels.update(PASS_LEVELS[earlier])
    if state == cm.WAIT:
        levels["mo_los"] = 1
    env.set(**levels)
    await env.wait_state(state, limit)
    # RDE and DD pass on ad_converged, so drop it on entry, inside the settle time
    if state in (cm.RDE, cm.DD):
        env.set(ad_converged=0)


@cocotb.test()
async def acquisition_path(dut):
    """Each state waits for its own condition and passes within the settle time."""
    env = Env(dut, seed=31)
    env.set(**ALL_LOW)
    env.set(mo_los=1)
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    rng = random.Random(31)
    order = [cm.WAIT, cm.CMA, cm.FRAME, cm.FOE, cm.CPR, cm.DD]
    for state, following in zip(order, order[1:] + [cm.LOCKED]):
        await env.wait_state(state)
        hold = rng.randint(cm.SETTLE + 5, 300)
        await env.clocks(hold)
        assert env.state() == state, f"left {cm.STATE_NAMES[state]} early"
        mark = mon.mark()
        levels = dict(PASS_LEVELS[state])
        if state == cm.DD:
            # hold DD with every lock level high until an EVM result is taken
            status_base = env.status["mo_status"]
            env.set(ad_converged=1, mo_status=status_base & ~(1 << cm.MON_ST_EVM_VALID))
            await env.clocks(cm.SETTLE + 40)
            assert env.state() == cm.DD, "left DD without an EVM result"
            mark = mon.mark()
            levels = {"mo_status": status_base}
        env.set(**levels)
        await env.wait_state(following, 8)
        if state == cm.CMA:
            env.set(ad_converged=0)
        log(dut, f"{cm.STATE_NAMES[state]} -> {cm.STATE_NAMES[following]} after {hold} clocks")
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert irq == 1 << cm.IRQ_LOCKED, f"IRQ_STATUS {irq:#x}"
    assert (await cause(env))[0] == cm.CAUSE_NONE
    status = await env.apb.read(REG["STATUS"])
    assert status & 0xF == cm.LOCKED and status >> 4 & 1
    log(dut, names(mon.states_since(0)))

    # 16QAM takes RDE between CPR and DD
    await env.apb.write(REG["SH_FORMAT"], 1)
    frame = await env.apb.read(REG["FRAME"])
    await env.apb.write(REG["COMMIT"], (frame & 0xFFFF) + 2)
    while await env.apb.read(REG["ACT_FORMAT"]) != 1:
        await env.clocks(100)
    mark = mon.mark()
    await env.apb.write(REG["CTRL"], 0x7)
    await env.wait_state(cm.CPR)
    env.set(ad_converged=0)
    await env.wait_state(cm.RDE)
    await env.clocks(50)
    assert env.state() == cm.RDE
    env.set(ad_converged=1)
    await env.wait_state(cm.LOCKED, 100)
    path = mon.states_since(mark)
    assert path == [cm.LOCKED, cm.WAIT, cm.CMA, cm.FRAME, cm.FOE, cm.CPR, cm.RDE, cm.DD,
                    cm.LOCKED], names(path)
    assert (await cause(env))[0] == cm.CAUSE_HOST
    assert len(mon.clears_since(mark)) == 1
    log(dut, names(path))


@cocotb.test()
async def timeouts(dut):
    """Every timed state leaves after exactly 256 x TO clocks, with adc_valid low."""
    env = Env(dut, seed=32)
    env.chain.hold_low = True
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], 1 << cm.IRQ_TIMEOUT)
    rng = random.Random(32)
    for state in (cm.WAIT, cm.CMA, cm.FRAME, cm.FOE, cm.CPR, cm.DD, cm.RDE):
        # only the state under test times out
        await env.apb.write(REG["CTRL"], 0)
        for other in cm.TIMED_STATES:
            await env.apb.write(REG["SEQ_TO_" + cm.STATE_NAMES[other]], 0)
        timeout = rng.randint(1, 3)
        await env.apb.write(REG["SEQ_TO_" + cm.STATE_NAMES[state]], timeout)
        await env.apb.write(REG["IRQ_STATUS"], cm.IRQ_MASK)
        env.set(**ALL_LOW)
        if state == cm.WAIT:
            env.set(mo_los=1)
        if state == cm.RDE:
            await env.apb.write(REG["SH_FORMAT"], 1)
        mark = mon.mark()
        await env.apb.write(REG["CTRL"], 3)
        if state == cm.RDE:
            await _force_16qam(env)
            await env.apb.write(REG["CTRL"], 0)
            mark = mon.mark()
            await env.apb.write(REG["CTRL"], 3)
        await go_to(env, state)
        start = mon.entry(mark, state)
        await env.clocks(256 * timeout + 10)
        end = None
        for index in range(start + 1, len(mon.trace)):
            if mon.trace[index][1] != state or mon.trace[index][2]:
                end = index
                break
        assert end is not None, f"{cm.STATE_NAMES[state]} never timed out"
        assert end - start == 256 * timeout, (
            f"{cm.STATE_NAMES[state]} left after {end - start} clocks, TO={timeout}"
        )
        assert mon.trace[end][1] == cm.WAIT and mon.trace[end][2] == 1, "no restart from WAIT"
        code, where, _ = await cause(env)
        assert (code, where) == (cm.CAUSE_TIMEOUT, state), f"cause {code} in {where}"
        irq = await env.apb.read(REG["IRQ_STATUS"])
        assert irq >> cm.IRQ_TIMEOUT & 1 and int(dut.irq.value) == 1
        log(dut, f"{cm.STATE_NAMES[state]} timed out after 256 x {timeout} clocks")
    await env.apb.write(REG["SH_FORMAT"], 0)


async def _force_16qam(env):
    """Make 16QAM the active format with a commit."""
    env.chain.hold_low = False
    frame = await env.apb.read(REG["FRAME"])
    await env.apb.write(REG["COMMIT"], (frame & 0xFFFF) + 1)
    while await env.apb.read(REG["ACT_FORMAT"]) != 1:
        await env.clocks(100)
    env.chain.hold_low = True


@cocotb.test()
async def watchdog_and_los(dut):
    """adc_valid held low in every state: the watchdog and LOS restart from WAIT."""
    env = Env(dut, seed=33)
    env.chain.hold_low = True
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["SH_FORMAT"], 1)
    await _force_16qam(env)
    for source, code in (("mo_watchdog", cm.CAUSE_WATCHDOG), ("mo_los", cm.CAUSE_LOS)):
        for state in (cm.CMA, cm.FRAME, cm.FOE, cm.CPR, cm.RDE, cm.DD, cm.LOCKED):
            await env.apb.write(REG["CTRL"], 0)
            await env.apb.write(REG["CTRL"], 3)
            await go_to(env, state)
            await env.clocks(random.Random(state).randint(0, 40))
            mark = mon.mark()
            env.set(**{source: 1})
            await env.wait_state(cm.WAIT, 4)
            at = mon.entry(mark, cm.WAIT)
            assert at - mark <= 3, f"{source} took {at - mark} clocks"
            assert mon.clears_since(mark) == [at], "seq_clear not on the WAIT entry"
            await env.clocks(300)
            assert env.state() == cm.WAIT, "left WAIT with the source still high"
            got, where, _ = await cause(env)
            assert (got, where) == (code, state), f"cause {got} in {where}"
            irq = await env.apb.read(REG["IRQ_STATUS"])
            assert irq >> cm.IRQ_LOS & 1
            await env.apb.write(REG["IRQ_STATUS"], irq)
            env.set(**{source: 0})
            await env.wait_state(cm.CMA, 40)
            log(dut, f"{source} in {cm.STATE_NAMES[state]}: restart from WAIT")


@cocotb.test()
async def locked_recovery(dut):
    """Each loss in LOCKED restarts from its state, records its cause and relocks."""
    env = Env(dut, seed=34, chain_kwargs={"valid_prob": 0.8})
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    status_base = env.status["mo_status"]
    cases = [
        ("slip", cm.FRAME, cm.CAUSE_SLIP, cm.IRQ_SLIP),
        ("found", cm.FRAME, cm.CAUSE_FRAME, cm.IRQ_FRAME_LOSS),
        ("lol_miss", cm.FRAME, cm.CAUSE_FRAME, cm.IRQ_FRAME_LOSS),
        ("lol_evm", cm.FRAME, cm.CAUSE_EVM, cm.IRQ_LOL),
        ("lol_slip", cm.FRAME, cm.CAUSE_SLIP, cm.IRQ_SLIP),
        ("singular", cm.CMA, cm.CAUSE_SINGULAR, cm.IRQ_SINGULAR),
        ("los", cm.WAIT, cm.CAUSE_LOS, cm.IRQ_LOS),
        ("watchdog", cm.WAIT, cm.CAUSE_WATCHDOG, cm.IRQ_LOS),
    ]
    count = 0
    for name, restart, code, irq_bit in cases:
        await env.apb.write(REG["IRQ_STATUS"], cm.IRQ_MASK)
        mark = mon.mark()
        if name == "slip":
            env.chain.slip_next = True
        elif name == "found":
            env.set(sy_found=0)
        elif name.startswith("lol"):
            bit = {"lol_miss": cm.MON_ST_LOL_MISS, "lol_slip": cm.MON_ST_LOL_SLIP,
                   "lol_evm": cm.MON_ST_LOL_EVM}[name]
            env.set(mo_status=status_base | 1 << bit, mo_lol=1)
        elif name == "singular":
            await env.pulse("ad_singular")
        elif name == "los":
            env.set(mo_los=1)
        else:
            env.set(mo_watchdog=1)
        await env.wait_state(restart, 200)
        count += 1
        got, where, restarts = await cause(env)
        assert (got, where) == (code, cm.LOCKED), f"{name}: cause {got} in {where}"
        assert restarts == count, f"restart count {restarts}, wanted {count}"
        irq = await env.apb.read(REG["IRQ_STATUS"])
        assert irq == 1 << irq_bit, f"{name}: IRQ_STATUS {irq:#x}"
        assert int(dut.irq.value) == 1
        reseeds = mon.reseeds_since(mark)
        clears = mon.clears_since(mark)
        assert len(reseeds) == (name == "singular"), f"{name}: {len(reseeds)} reseeds"
        assert len(clears) == (restart == cm.WAIT), f"{name}: {len(clears)} clears"
        # the cause goes away by itself
        env.set(sy_found=1, mo_lol=0, mo_status=status_base, mo_los=0, mo_watchdog=0)
        if name == "singular":
            await env.clocks(100)
            assert env.state() == cm.CMA, "CMA passed before the re-seed was pushed"
            await env.pulse("ad_reseed_done")
        await env.wait_state(cm.LOCKED, 2000)
        path = mon.states_since(mark)
        log(dut, f"{name}: {names(path)}")
        assert path[0] == cm.LOCKED and path[1] == restart and path[-1] == cm.LOCKED


@cocotb.test()
async def dd_loss_of_lock(dut):
    """In DD, a pilot-EVM loss of lock holds the state, and an uncorrectable slip restarts at FRAME."""
    env = Env(dut, seed=37, chain_kwargs={"valid_prob": 0.8})
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    status_base = env.status["mo_status"]
    await go_to(env, cm.DD)

    # an EVM cause only keeps DD from locking
    env.set(mo_status=status_base | 1 << cm.MON_ST_LOL_EVM, mo_lol=1, ad_converged=1)
    await env.clocks(300)
    assert env.state() == cm.DD, f"EVM loss of lock left DD for {cm.STATE_NAMES[env.state()]}"
    assert (await cause(env))[2] == 0, "EVM loss of lock in DD recorded a restart"
    log(dut, "EVM loss of lock holds DD")

    # the held slip cause restarts at FRAME
    await env.apb.write(REG["IRQ_STATUS"], cm.IRQ_MASK)
    mark = mon.mark()
    env.set(mo_status=status_base | 1 << cm.MON_ST_LOL_SLIP, mo_lol=1)
    await env.wait_state(cm.FRAME, 40)

    # zm_mon drops the cause on the state change
    env.set(mo_lol=0, mo_status=status_base)
    got, where, restarts = await cause(env)
    assert (got, where, restarts) == (cm.CAUSE_SLIP, cm.DD, 1), f"cause {got} in {where}, {restarts} restarts"
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert irq == 1 << cm.IRQ_SLIP, f"IRQ_STATUS {irq:#x}"
    assert not mon.clears_since(mark), "restart at FRAME pulsed seq_clear"
    log(dut, "uncorrectable slip in DD restarts at FRAME")

    await env.wait_state(cm.LOCKED, 2000)
    log(dut, f"DD slip recovery: {names(mon.states_since(mark))}")


@cocotb.test()
async def dd_frame_miss(dut):
    """In DD, frame misses up to MISS_MAX restart at FRAME with cause FRAME."""
    env = Env(dut, seed=39, chain_kwargs={"valid_prob": 0.8})
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    status_base = env.status["mo_status"]
    await go_to(env, cm.DD)
    await env.clocks(cm.SETTLE + 4)
    mark = mon.mark()
    env.set(mo_status=status_base | 1 << cm.MON_ST_LOL_MISS, mo_lol=1, ad_converged=1)
    await env.wait_state(cm.FRAME, 40)
    env.set(mo_lol=0, mo_status=status_base)
    got, where, restarts = await cause(env)
    assert (got, where, restarts) == (cm.CAUSE_FRAME, cm.DD, 1), f"cause {got} in {where}, {restarts} restarts"
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert irq == 1 << cm.IRQ_FRAME_LOSS, f"IRQ_STATUS {irq:#x}"
    assert not mon.clears_since(mark), "restart at FRAME pulsed seq_clear"
    await env.wait_state(cm.LOCKED, 2000)
    log(dut, f"DD frame loss recovery: {names(mon.states_since(mark))}")


# status bits of the loss-of-lock events
LOL_BITS = {"lol_miss": cm.MON_ST_LOL_MISS, "lol_slip": cm.MON_ST_LOL_SLIP, "lol_evm": cm.MON_ST_LOL_EVM}


@cocotb.test()
async def causes_in_one_clock(dut):
    """Every pair of restart events that meet in one clock in LOCKED: the earlier row of the recovery table wins."""
    env = Env(dut, seed=38, chain_kwargs={"valid_prob": 0.8})
    await env.start()
    mon = Monitor(env)
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    status_base = env.status["mo_status"]
    events = ("los", "watchdog", "singular", "found_low", "lol_miss", "lol_slip", "lol_evm")
    count = 0
    for pair in itertools.combinations(events, 2):
        target, code = cm.restart(cm.LOCKED, set(pair))
        # the frame loss check waits for the settle time of the state
        await env.clocks(cm.SETTLE)
        await env.apb.write(REG["IRQ_STATUS"], cm.IRQ_MASK)
        mark = mon.mark()

        # raise both events in the same clock
        levels = {"mo_status": status_base}
        for event in pair:
            if event in ("los", "watchdog"):
                levels[f"mo_{event}"] = 1
            elif event == "found_low":
                levels["sy_found"] = 0
            elif event == "singular":
                levels["ad_singular"] = 1
            else:
                levels["mo_status"] |= 1 << LOL_BITS[event]
                levels["mo_lol"] = 1
        await RisingEdge(dut.clk)
        env.set(**levels)
        await RisingEdge(dut.clk)
        env.set(ad_singular=0)
        await env.wait_state(target, 40)
        count += 1

        # check the cause, the state left, the count and the interrupt
        got, where, restarts = await cause(env)
        irq = await env.apb.read(REG["IRQ_STATUS"]) & ~(1 << cm.IRQ_LOCKED)
        log(dut, f"{pair[0]} and {pair[1]}: restart at {cm.STATE_NAMES[target]}, cause {got}")
        assert (got, where, restarts) == (code, cm.LOCKED, count), \
            f"{pair}: cause {got} in {where}, {restarts} restarts, expected {code}"
        assert irq == 1 << cm.CAUSE_IRQ[code], f"{pair}: IRQ_STATUS {irq:#x}"
        assert mon.states_since(mark)[:2] == [cm.LOCKED, target], names(mon.states_since(mark))

        # clear the events and relock
        env.set(sy_found=1, mo_lol=0, mo_status=status_base, mo_los=0, mo_watchdog=0)
        if code == cm.CAUSE_SINGULAR:
            await env.clocks(20)
            await env.pulse("ad_reseed_done")
        await env.wait_state(cm.LOCKED, 3000)


@cocotb.test()
async def host_control(dut):
    """SEQ_EN low parks the sequencer in IDLE and RESTART restarts from WAIT."""
    env = Env(dut, seed=35)
    await env.start()
    mon = Monitor(env)
    await acquire(env)
    await env.apb.write(REG["CTRL"], 0x2)
    await env.wait_state(cm.IDLE, 4)
    await env.clocks(200)
    assert env.state() == cm.IDLE
    assert (await env.apb.read(REG["CTRL"])) == 0x2
    mark = mon.mark()
    await env.apb.write(REG["CTRL"], 0x3)
    await env.wait_state(cm.LOCKED, 500)
    assert mon.states_since(mark)[:2] == [cm.IDLE, cm.WAIT]
    assert (await cause(env))[0] == cm.CAUSE_NONE, "enable recorded a cause"
    mark = mon.mark()
    await env.apb.write(REG["CTRL"], 0x7)
    assert (await env.apb.read(REG["CTRL"])) == 0x3, "RESTART reads back"
    await env.wait_state(cm.LOCKED, 500)
    assert mon.states_since(mark)[:3] == [cm.LOCKED, cm.WAIT, cm.CMA]
    assert (await cause(env))[:2] == (cm.CAUSE_HOST, cm.LOCKED)
    log(dut, "host control checked")


@cocotb.test()
async def reset_while_locked(dut):
    """A reset in LOCKED under traffic returns to IDLE and reacquires."""
    env = Env(dut, seed=36, chain_kwargs={"valid_prob": 0.7})
    await env.start()
    await acquire(env)
    await env.apb.write(REG["SEQ_TO_CMA"], 5)
    await env.apb.write(REG["SH_TAPS"], 7)
    await env.apb.write(REG["COMMIT"], 3)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.seq_state.value) == cm.IDLE
        assert int(dut.seq_clear.value) == 0 and int(dut.cm_tok.value) == 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    # access in the first clock after reset
    assert await env.apb.read(REG["SEQ_TO_CMA"]) == 0x2000
    assert (await cause(env)) == (cm.CAUSE_NONE, cm.IDLE, 0)
    assert await env.apb.read(REG["COMMIT_STATUS"]) == 0
    await env.wait_state(cm.LOCKED, 500)
    log(dut, "reset while locked checked")
