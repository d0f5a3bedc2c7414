"""zm_sincos against the formula of its table."""

import math

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge


def reference(phase):
    angle = 2 * math.pi * phase / 1024
    return math.floor(2047 * math.cos(angle) + 0.5), math.floor(2047 * math.sin(angle) + 0.5)


@cocotb.test()
async def every_phase(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    phases = list(range(1024)) + [0, 0]
    for index, phase in enumerate(phases):
        dut.sc_phase.value = phase
        await RisingEdge(dut.clk)
        if index >= 2 and index - 2 < 1024:
            seen = (dut.sc_cos.value.to_signed(), dut.sc_sin.value.to_signed())
            want = reference(phases[index - 2])
            assert seen == want, f"phase {phases[index - 2]}: {seen}, expected {want}"
    dut._log.info("checked 1024 phases")
