"""zm_foe_atan against the CORDIC of the foe model, bit for bit."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from zmdv.model import foe as foe_model

IN_W = 18
LATENCY = 8
SEED = 2719


@cocotb.test()
async def atan_matches_model(dut):
    """Random and edge vectors, one a clock, each angle equal to the model's."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = random.Random(SEED)
    low, high = -(1 << (IN_W - 1)), (1 << (IN_W - 1)) - 1
    edges = [low, -1, 0, 1, high]
    stimulus = [(x, y) for x in edges for y in edges]
    stimulus += [(rng.randint(low, high), rng.randint(low, high)) for _ in range(2000)]
    stimulus += [(rng.randint(-300, 300), rng.randint(-300, 300)) for _ in range(500)]

    expected = []
    mismatches = 0
    for index, (x, y) in enumerate(stimulus + [(0, 0)] * LATENCY):
        dut.at_x.value = x & ((1 << IN_W) - 1)
        dut.at_y.value = y & ((1 << IN_W) - 1)
        expected.append(foe_model.atan(x, y) & 0xFFFF)
        await RisingEdge(dut.clk)
        if index >= LATENCY:
            seen = dut.at_angle.value.to_unsigned()
            want = expected[index - LATENCY]
            if seen != want:
                mismatches += 1
                if mismatches <= 5:
                    dut._log.error(f"vector {index - LATENCY} {stimulus[index - LATENCY]}: angle {seen}, model {want}")
        if index and index % 1000 == 0:
            dut._log.info(f"{index} vectors, {mismatches} mismatches")
    assert mismatches == 0, f"{mismatches} of {len(stimulus)} angles differ from the model"
