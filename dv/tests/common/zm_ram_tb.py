"""zm_ram against a Python array."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from zmdv.sim import params_from_env


@cocotb.test()
async def random_access(dut):
    params = params_from_env()
    width, depth = params["WIDTH"], params["DEPTH"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = random.Random(9)
    memory = {}
    expected = None
    checked = 0
    for cycle in range(4000):
        await FallingEdge(dut.clk)

        # compare the word read on the last edge
        if expected is not None:
            seen = int(dut.ram_rdata.value)
            assert seen == expected, f"cycle {cycle}: read {seen:x}, expected {expected:x}"
            checked += 1

        # drive the next access
        enable = rng.random() < 0.8
        write = rng.random() < 0.5
        address = rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.ram_en.value = int(enable)
        dut.ram_we.value = int(write)
        dut.ram_addr.value = address
        dut.ram_wdata.value = data

        # a read returns the word before a write in the same clock, and the
        # read data holds while the RAM is not enabled
        if enable:
            expected = memory.get(address)
            if write:
                memory[address] = data
    dut._log.info(f"checked {checked} reads")
    assert checked > 1000
