"""zm_ctl through two-clock resets from random register state."""

import json
import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ctl.ctl_apb import reset_value
from reset_unit_tb import output_ports, quiet_inputs, record_outputs
from zmdv import ctl_model as cm
from zmdv.ctl_env import Env, log

RESET_CLOCKS = 2


async def reset_then_read(dut, env, addr):
    """Hold reset for two clocks, then start a read whose setup phase is the first clock after it."""
    env.chain.reset()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(RESET_CLOCKS):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.pready.value) == 0, "pready in reset"
        assert int(dut.cm_tok.value) == 0, "token in reset"
        assert int(dut.irq.value) == 0, "irq in reset"
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.paddr.value = addr
    dut.pwrite.value = 0
    dut.pstrb.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    for waits in range(100):
        await ReadOnly()
        if int(dut.pready.value):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("no pready within 100 clocks of the first read after reset")
    data, error = int(dut.prdata.value), int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return data, error, waits


@cocotb.test()
async def short_resets(dut):
    """A two-clock reset from random state and one in mid-traffic, each with a read in the first clock after it."""
    quiet_inputs(dut, "ctl")
    env = Env(dut, seed=21, chain_kwargs={"valid_prob": 0.7})
    records = []
    cocotb.start_soon(record_outputs(dut, output_ports("ctl"), records))
    await env.start(reset_clocks=RESET_CLOCKS)
    status = await env.apb.read(cm.BY_NAME["ID"].addr)
    log(dut, f"first read after the power-on reset: {status}")

    # traffic: a pending commit, interrupts on, a window access
    await env.apb.write(cm.BY_NAME["SH_TAPS"].addr, 7)
    await env.apb.write(cm.BY_NAME["IRQ_ENABLE"].addr, cm.IRQ_MASK)
    await env.apb.write(cm.BY_NAME["COMMIT"].addr, 2)
    await env.apb.read(cm.WINDOWS["cd"][0])
    await env.clocks(40)

    for name in ("ID", "IRQ_STATUS", "COMMIT_STATUS"):
        reg = cm.BY_NAME[name]
        data, error, waits = await reset_then_read(dut, env, reg.addr)
        log(dut, f"{name} read in the first clock after a two-clock reset: 0x{data:08x}, {waits} wait clocks")
        want = cm.ID_VALUE if name == "ID" else 0
        assert not error and data == want, f"{name} reads 0x{data:08x} with pslverr {error} after reset"
        await env.clocks(60)

    # every register is back at its reset value
    for reg in cm.REGS:
        if reg.access in ("RW", "RC", "W1C"):
            value = await env.apb.read(reg.addr)
            assert value == reset_value(reg, env.params), f"{reg.name} survived reset"
    await env.clocks(100)

    dump = os.environ.get("ZM_RESET_DUMP")
    if dump:
        with open(dump, "w") as handle:
            json.dump({"outputs": output_ports("ctl"), "records": records}, handle)
        log(dut, f"{len(records)} output records written to {dump}")

