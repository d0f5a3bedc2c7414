"""zm_lfsr against a bit-serial reference."""

import random

import cocotb
from cocotb.triggers import Timer

from zmdv.sim import params_from_env


def reference(state, count):
    bits = []
    for _ in range(count):
        msb = (state >> 22) & 1
        bits.append(msb)
        state = ((state << 1) & 0x7FFFFF) | (msb ^ ((state >> 17) & 1))
    return bits, state


@cocotb.test()
async def unrolled_steps(dut):
    nbits = params_from_env()["NBITS"]
    rng = random.Random(11)
    for seed in [0x5D2C47, 0x1B6E93, 1, 0x7FFFFF] + [rng.randint(1, 0x7FFFFF) for _ in range(50)]:
        dut.lfsr_state.value = seed
        await Timer(1, unit="ns")
        bits, state = reference(seed, nbits)
        seen = int(dut.lfsr_bits.value)
        want = sum(bit << index for index, bit in enumerate(bits))
        assert seen == want, f"seed {seed:06x}: bits {seen:x}, expected {want:x}"
        assert int(dut.lfsr_next.value) == state, f"seed {seed:06x}: next state"
    dut._log.info("checked 54 seeds")
