"""Commit engine tests of zm_ctl: injection beat, deferral, refusal, cancel, lock, rebase."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from zmdv import ctl_model as cm
from zmdv.ctl_env import Env, acquire, log

REG = {name: reg.addr for name, reg in cm.BY_NAME.items()}


def make_env(dut, seed, valid_prob=0.6):
    rng = random.Random(seed)
    lat_sync = rng.randint(12, 120)
    chain = {
        "valid_prob": valid_prob,
        "lat_sync": lat_sync,
        "lat_mimo": rng.randint(4, lat_sync - 2),
        "lat_demap": rng.randint(4, 40),
        "start_pos": rng.randrange(0, 1 << 20),
    }
    log(dut, f"chain latencies {chain}")
    return Env(dut, seed=seed, chain_kwargs=chain, window_delay=3), rng


async def frame(env):
    """Superframe and beat of the last beat that left sync."""
    value = await env.apb.read(REG["FRAME"])
    return value & 0xFFFF, (value >> 16) & 0xFFF


async def random_shadow(env, rng):
    """Write a random legal value into every shadow register."""
    values = {}
    for name in cm.COMMITTED:
        reg = "SH_" + name
        values[name] = rng.choice(cm.legal_values(reg, env.params))
        await env.apb.write(REG[reg], values[name])
    return values


async def pending(env):
    dut = env.dut
    await ReadOnly()
    return {
        "FORMAT": int(dut.cm_pend_format.value),
        "CD_BANK": int(dut.cm_pend_cd_bank.value),
        "TAPS": int(dut.cm_pend_taps.value),
        "MU": int(dut.cm_pend_mu.value),
        "TR_GAIN": int(dut.cm_pend_tr_gain.value),
        "FOE_GAIN": int(dut.cm_pend_foe_gain.value),
        "NPHASE": int(dut.cm_pend_nphase.value),
    }


async def commit(env, target, expect_err=False):
    """Write COMMIT and return the clock in which it completed."""
    await env.apb.write(REG["COMMIT"], target, expect_err=expect_err)
    return env.apb.ready_cycle


async def wait_status(env, bit, limit=200000, state=True):
    for count in range(limit):
        status = await env.apb.read(REG["COMMIT_STATUS"])
        if bool(status >> bit & 1) == state:
            return status
    raise AssertionError(f"COMMIT_STATUS bit {bit} never {int(state)}")


async def wait_done(env, limit=200000):
    """Wait until the commit engine is idle again."""
    for _ in range(limit):
        status = await env.apb.read(REG["COMMIT_STATUS"])
        if not status & ((1 << cm.CS_ARMED) | (1 << cm.CS_INFLIGHT)):
            return status
    raise AssertionError("commit never finished")


def flags(status):
    names = ("ARMED", "INFLIGHT", "DONE", "DEFERRED", "REFUSED", "UNLOCKED", "OFFBOUND",
             "CANCELLED")
    return ",".join(n for i, n in enumerate(names) if status >> i & 1) + f" sf={status >> 16}"


async def check_applied(env, status, target, deferred, shadow, unlocked=False, offbound=False):
    """Check the outcome of a finished commit against the model."""
    beats_sf = env.chain.beats_sf
    assert status >> cm.CS_DONE & 1, f"not done: {flags(status)}"
    assert status >> cm.CS_SF == target, f"target {status >> cm.CS_SF}, model {target}"
    assert bool(status >> cm.CS_DEFERRED & 1) == deferred, f"{flags(status)}, deferred {deferred}"
    assert bool(status >> cm.CS_UNLOCKED & 1) == unlocked, f"{flags(status)}, unlocked {unlocked}"
    assert bool(status >> cm.CS_OFFBOUND & 1) == offbound, f"{flags(status)}, off {offbound}"
    if not offbound:
        where = env.chain.tokens[-1]
        assert where == target * beats_sf, (
            f"token left sync at sf {where // beats_sf} beat {where % beats_sf}, "
            f"wanted sf {target} beat 0"
        )
    for name, value in shadow.items():
        active = await env.apb.read(REG["ACT_" + name])
        assert active == value, f"ACT_{name} {active:#x}, committed {value:#x}"


@cocotb.test()
async def on_boundary(dut):
    """Commits land on beat 0 of their superframe with gaps in adc_valid."""
    env, rng = make_env(dut, 21)
    await env.start()
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    for trial in range(6):
        shadow = await random_shadow(env, rng)
        sf, beat = await frame(env)
        target = (sf + rng.randint(1, 2)) & 0xFFFF
        ready = await commit(env, target)
        assert await pending(env) == shadow, "pending bank differs from the shadow"
        # later shadow writes leave the pending bank alone
        await random_shadow(env, rng)
        assert await pending(env) == shadow, "pending bank moved after acceptance"
        status = await wait_done(env)
        arm_pos = env.chain.first_beat_from(ready)
        want, deferred = cm.expected_target(target, arm_pos, env.chain.beats_sf)
        await check_applied(env, status, want, deferred, shadow)
        irq = await env.apb.read(REG["IRQ_STATUS"])
        assert irq >> cm.IRQ_COMMIT_DONE & 1, f"done not raised {irq:#x}"
        assert int(dut.irq.value) == 1
        await env.apb.write(REG["IRQ_STATUS"], irq)
        log(dut, f"commit {trial} to sf {target} from sf {sf} beat {beat}: {flags(status)}")


@cocotb.test()
async def long_gaps(dut):
    """adc_valid held low for long stretches while a commit is armed."""
    env, rng = make_env(dut, 22, valid_prob=0.3)
    await env.start()
    await acquire(env)
    for trial in range(3):
        shadow = await random_shadow(env, rng)
        sf, _ = await frame(env)
        target = (sf + 1) & 0xFFFF
        ready = await commit(env, target)
        for _ in range(3):
            env.chain.hold_low = True
            await env.clocks(rng.randint(200, 700))
            env.chain.hold_low = False
            await env.clocks(rng.randint(50, 400))
        status = await wait_done(env)
        arm_pos = env.chain.first_beat_from(ready)
        want, deferred = cm.expected_target(target, arm_pos, env.chain.beats_sf)
        await check_applied(env, status, want, deferred, shadow,
                            unlocked=False)
        log(dut, f"gapped commit {trial}: {flags(status)}")


@cocotb.test()
async def deferral(dut):
    """Commits written past, too close to, or during the training of their boundary."""
    env, rng = make_env(dut, 23)
    await env.start()
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    beats_sf = env.chain.beats_sf
    training_beats = max(1, 64 // env.params["P"])
    cases = ["past", "far_past", "too_close", "training", "ahead"]
    seen = set()
    for case in cases:
        shadow = await random_shadow(env, rng)
        sf, beat = await frame(env)
        if case == "too_close":
            # wait for the end of a superframe, when beat 0 of the next is in flight
            while beat < beats_sf - 4:
                sf, beat = await frame(env)
            target = (sf + 1) & 0xFFFF
        elif case == "training":
            while not (beat < training_beats):
                sf, beat = await frame(env)
            target = sf
        elif case == "past":
            target = sf
        elif case == "far_past":
            target = (sf - 7) & 0xFFFF
        else:
            target = (sf + 2) & 0xFFFF
        ready = await commit(env, target)
        status = await wait_done(env)
        arm_pos = env.chain.first_beat_from(ready)
        want, deferred = cm.expected_target(target, arm_pos, beats_sf)
        if deferred:
            seen.add(case)
        await check_applied(env, status, want, deferred, shadow)
        irq = await env.apb.read(REG["IRQ_STATUS"])
        assert bool(irq >> cm.IRQ_COMMIT_DEFER & 1) == deferred, f"defer irq {irq:#x}"
        await env.apb.write(REG["IRQ_STATUS"], irq)
        log(dut, f"{case}: wrote sf {target} at sf {sf} beat {beat}: {flags(status)}")
    assert seen >= {"past", "far_past", "too_close", "training"}, f"deferred cases {seen}"


@cocotb.test()
async def refusal(dut):
    """A second commit is refused while one is armed or in flight."""
    env, rng = make_env(dut, 24)
    await env.start()
    await env.apb.write(REG["IRQ_ENABLE"], cm.IRQ_MASK)
    await acquire(env)
    # a COMMIT write without strobes is no request, so nothing is armed
    idle = await env.apb.read(REG["COMMIT_STATUS"])
    await env.apb.write(REG["COMMIT"], rng.getrandbits(32), strb=0)
    assert await env.apb.read(REG["COMMIT_STATUS"]) == idle, "a write without strobes armed a commit"
    assert int(env.dut.cm_bank_lock.value) == 0, "bank lock after a write without strobes"
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert not irq & (1 << cm.IRQ_COMMIT_DEFER | 1 << cm.IRQ_COMMIT_REFUSE), f"IRQ_STATUS {irq:#x}"
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    target = (sf + 2) & 0xFFFF
    ready = await commit(env, target)
    await random_shadow(env, rng)
    # while armed it is answered as busy but refuses nothing
    await env.apb.write(REG["COMMIT"], (target + 1) & 0xFFFF, strb=0, expect_err=True)
    status = await env.apb.read(REG["COMMIT_STATUS"])
    assert status & 0xFF == 1 << cm.CS_ARMED, flags(status)
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert not irq >> cm.IRQ_COMMIT_REFUSE & 1, f"IRQ_STATUS {irq:#x}"
    await commit(env, (target + 1) & 0xFFFF, expect_err=True)
    status = await env.apb.read(REG["COMMIT_STATUS"])
    assert status >> cm.CS_REFUSED & 1 and status >> cm.CS_ARMED & 1, flags(status)
    assert status >> cm.CS_SF == target, "refused commit moved the target"
    irq = await env.apb.read(REG["IRQ_STATUS"])
    assert irq >> cm.IRQ_COMMIT_REFUSE & 1
    # refuse again once the token is in flight
    await wait_status(env, cm.CS_INFLIGHT)
    await commit(env, (target + 3) & 0xFFFF, expect_err=True)
    status = await wait_done(env)
    arm_pos = env.chain.first_beat_from(ready)
    want, deferred = cm.expected_target(target, arm_pos, env.chain.beats_sf)
    await check_applied(env, status, want, deferred, shadow)
    assert status >> cm.CS_REFUSED & 1
    # the next commit is accepted and clears the old flags
    await random_shadow(env, rng)
    sf, _ = await frame(env)
    await commit(env, (sf + 2) & 0xFFFF)
    status = await env.apb.read(REG["COMMIT_STATUS"])
    assert status & 0xFF == 1 << cm.CS_ARMED, flags(status)
    await wait_done(env)
    log(dut, "refusal checked")


@cocotb.test()
async def cancel(dut):
    """The host cancels an armed commit, never one in flight."""
    env, rng = make_env(dut, 25)
    await env.start()
    await acquire(env)
    active = {name: await env.apb.read(REG["ACT_" + name]) for name in cm.COMMITTED}
    await random_shadow(env, rng)
    sf, _ = await frame(env)
    tokens = len(env.chain.tokens)
    await commit(env, (sf + 2) & 0xFFFF)
    await env.clocks(rng.randint(1, 200))
    await env.apb.write(REG["COMMIT_CANCEL"], 1)
    status = await env.apb.read(REG["COMMIT_STATUS"])
    assert status & 0xFF == 1 << cm.CS_CANCELLED, flags(status)
    assert int(env.dut.cm_bank_lock.value) == 0, "bank lock held after cancel"
    await env.clocks(3 * env.chain.beats_sf)
    assert len(env.chain.tokens) == tokens, "a cancelled commit injected a token"
    for name, value in active.items():
        assert await env.apb.read(REG["ACT_" + name]) == value, f"ACT_{name} changed"
    # a cancel write with bit 0 clear does nothing
    sf, _ = await frame(env)
    shadow = await random_shadow(env, rng)
    ready = await commit(env, (sf + 1) & 0xFFFF)
    await env.apb.write(REG["COMMIT_CANCEL"], 0xFFFFFFFE)
    assert (await env.apb.read(REG["COMMIT_STATUS"])) >> cm.CS_ARMED & 1
    # too late once the token is in flight
    await wait_status(env, cm.CS_INFLIGHT)
    await env.apb.write(REG["COMMIT_CANCEL"], 1, expect_err=True)
    status = await wait_done(env)
    want, deferred = cm.expected_target((sf + 1) & 0xFFFF, env.chain.first_beat_from(ready),
                                        env.chain.beats_sf)
    await check_applied(env, status, want, deferred, shadow)
    # a cancel with nothing armed is accepted and changes nothing
    await env.apb.write(REG["COMMIT_CANCEL"], 1)
    assert await env.apb.read(REG["COMMIT_STATUS"]) == status
    log(dut, "cancel checked")


@cocotb.test()
async def bank_lock(dut):
    """CD bank writes are refused from commit acceptance until done."""
    env, rng = make_env(dut, 26)
    await env.start()
    await acquire(env)
    cd_base = cm.WINDOWS["cd"][0]
    lock_cycles = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.cm_bank_lock.value):
                lock_cycles.append(env.chain.cycle)

    cocotb.start_soon(watch())
    await env.apb.write(cd_base + 4, 0x0123)
    await env.apb.write(REG["SH_CD_BANK"], 1)
    sf, _ = await frame(env)
    ready = await commit(env, (sf + 1) & 0xFFFF)
    refused = 0
    for _ in range(100000):
        err = await env.apb.try_write(cd_base + 4 * rng.randrange(64), rng.getrandbits(24))
        status = await env.apb.read(REG["COMMIT_STATUS"])
        if not status & ((1 << cm.CS_ARMED) | (1 << cm.CS_INFLIGHT)):
            break
        assert err, "bank write accepted during a commit"
        refused += 1
    else:
        raise AssertionError("commit never finished")
    done_cycle = env.chain.cycle
    await env.apb.write(cd_base + 8, 0x0456)
    assert lock_cycles[0] == ready, f"lock from clock {lock_cycles[0]}, commit done at {ready}"
    assert lock_cycles == list(range(lock_cycles[0], lock_cycles[-1] + 1)), "lock dropped early"
    assert lock_cycles[-1] < done_cycle
    assert (await env.apb.read(REG["ACT_CD_BANK"])) == 1
    log(dut, f"{refused} bank writes refused over {len(lock_cycles)} locked clocks")


@cocotb.test()
async def rebase(dut):
    """A rebase re-checks an armed commit and never drops a token in flight."""
    env, rng = make_env(dut, 27)
    await env.start()
    await acquire(env)
    beats_sf = env.chain.beats_sf

    # forward past the target while armed: deferred to the next boundary
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    target = (sf + 2) & 0xFFFF
    await commit(env, target)
    env.chain.rebase_to = (sf + 5) * beats_sf + 3
    status = await wait_done(env)
    tok = env.chain.tokens[-1]
    assert tok % beats_sf == 0 and tok // beats_sf > sf + 5, f"token at {tok}"
    await check_applied(env, status, (tok // beats_sf) & 0xFFFF, True, shadow)
    log(dut, f"forward rebase: {flags(status)}")

    # backward while armed: the target is still ahead and is met exactly
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    target = (sf + 2) & 0xFFFF
    ready = await commit(env, target)
    env.chain.rebase_to = (sf - 3) * beats_sf + 11
    status = await wait_done(env)
    await check_applied(env, status, target, False, shadow)
    log(dut, f"backward rebase: {flags(status)}")

    # rebase with the token in flight: moved by mimo, applied off its boundary
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    target = (sf + 1) & 0xFFFF
    await commit(env, target)
    await wait_status(env, cm.CS_INFLIGHT)
    env.chain.move_token = True
    env.chain.rebase_to = env.chain.pos + rng.randint(3, 40)
    status = await wait_done(env)
    env.chain.move_token = False
    await check_applied(env, status, target, False, shadow, offbound=True)
    log(dut, f"rebase in flight: {flags(status)}")
    # rebase at sync after the token has passed mimo: off its boundary, not moved
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    await commit(env, (sf + 1) & 0xFFFF)
    await wait_status(env, cm.CS_INFLIGHT)
    env.chain.rebase_to = env.chain.pos + rng.randint(3, 40)
    status = await wait_done(env)
    await check_applied(env, status, (sf + 1) & 0xFFFF, False, shadow, offbound=True)
    log(dut, f"rebase at sync in flight: {flags(status)}")

    # rebase in the clock in which the old count meets the target: no token
    # on the stale position, and the target is met by the new count
    env.chain.valid_prob = 1.0
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    target = (sf + 2) & 0xFFFF
    env.chain.rebase_hit = False
    env.chain.rebase_at = (target * beats_sf, (sf - 4) * beats_sf + 17)
    await commit(env, target)
    status = await wait_done(env)
    assert env.chain.rebase_hit, "the rebase did not meet the token clock"
    await check_applied(env, status, target, False, shadow)
    log(dut, f"rebase in the token clock: {flags(status)}")

    frame_word = await env.apb.read(REG["FRAME"])
    assert frame_word >> 28 == 5, f"FRAME counts {frame_word >> 28} rebases, wanted 5"


@cocotb.test()
async def unlocked(dut):
    """Commits still apply without lock and say so."""
    env, rng = make_env(dut, 28)
    await env.start()
    # sequencer disabled
    await env.apb.write(REG["CTRL"], 0)
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    ready = await commit(env, (sf + 1) & 0xFFFF)
    status = await wait_done(env)
    want, deferred = cm.expected_target((sf + 1) & 0xFFFF, env.chain.first_beat_from(ready),
                                        env.chain.beats_sf)
    await check_applied(env, status, want, deferred, shadow, unlocked=True)
    # lock lost while the token is in flight
    await env.apb.write(REG["CTRL"], 3)
    await acquire(env)
    shadow = await random_shadow(env, rng)
    sf, _ = await frame(env)
    ready = await commit(env, (sf + 1) & 0xFFFF)
    await wait_status(env, cm.CS_INFLIGHT)
    env.set(mo_lol=1)
    status = await wait_done(env)
    env.set(mo_lol=0)
    want, deferred = cm.expected_target((sf + 1) & 0xFFFF, env.chain.first_beat_from(ready),
                                        env.chain.beats_sf)
    await check_applied(env, status, want, deferred, shadow, unlocked=True)
    log(dut, f"unlocked commits: {flags(status)}")
