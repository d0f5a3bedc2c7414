"""zm_recip against integer division."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from zmdv.sim import params_from_env


@cocotb.test()
async def reciprocals(dut):
    params = params_from_env()
    in_w, out_w, frac = params["IN_W"], params["OUT_W"], params["FRAC"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.rc_start.value = 0
    dut.rc_din.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    rng = random.Random(3)
    values = [0, 1, 2, 3, (1 << in_w) - 1, 1 << 16, (1 << 16) + 1, 65535]
    values += [rng.randint(1, (1 << in_w) - 1) for _ in range(40)]
    for value in values:
        dut.rc_din.value = value
        dut.rc_start.value = 1
        await RisingEdge(dut.clk)
        dut.rc_start.value = 0
        dut.rc_din.value = rng.randint(0, (1 << in_w) - 1)
        clocks = 0
        while True:
            await RisingEdge(dut.clk)
            clocks += 1
            if dut.rc_done.value == 1:
                break
            assert dut.rc_busy.value == 1, f"busy fell without done for {value}"
            assert clocks < frac + 10, "no done"
        want = (1 << out_w) - 1 if value == 0 else min((1 << out_w) - 1, (1 << frac) // value)
        # done is seen on the edge after the one that set it
        assert clocks == frac + 2, f"done after {clocks} clocks"
        assert int(dut.rc_dout.value) == want, f"1/{value}: {int(dut.rc_dout.value)}, expected {want}"
    dut._log.info(f"checked {len(values)} reciprocals")
