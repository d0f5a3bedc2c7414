"""zm_commit_stage switch point."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from zmdv.sim import params_from_env


@cocotb.test()
async def token_switch(dut):
    params = params_from_env()
    width, lat, reset_value = params["WIDTH"], params["LAT"], params["RESET_VALUE"]
    mask = (1 << width) - 1
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.cs_valid.value = 0
    dut.cs_tok.value = 0
    dut.cs_pend.value = 0
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    rng = random.Random(5)
    held = reset_value
    history = []
    for cycle in range(600):
        await FallingEdge(dut.clk)
        valid = rng.random() < 0.7
        tok = rng.random() < 0.05
        pend = rng.randint(0, mask)
        dut.cs_valid.value = int(valid)
        dut.cs_tok.value = int(tok)
        dut.cs_pend.value = pend
        await Timer(1, unit="ps")
        current = pend if (valid and tok) else held
        history.append(current)
        value = int(dut.cs_value.value)
        for stage in range(lat + 1):
            want = history[-1 - stage] if len(history) > stage else reset_value
            seen = (value >> (stage * width)) & mask
            assert seen == want, f"cycle {cycle} stage {stage}: {seen}, expected {want}"
        await RisingEdge(dut.clk)
        held = current
    dut._log.info("checked 600 cycles")

