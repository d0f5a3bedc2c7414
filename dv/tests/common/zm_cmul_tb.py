"""zm_cmul against exact integer arithmetic."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from zmdv.sim import params_from_env


def reference(a, b, out_w, shift):
    low, high = -(1 << (out_w - 1)), (1 << (out_w - 1)) - 1
    re = a[0] * b[0] - a[1] * b[1]
    im = a[0] * b[1] + a[1] * b[0]
    if shift:
        re, im = (re + (1 << (shift - 1))) >> shift, (im + (1 << (shift - 1))) >> shift
    return max(low, min(high, re)), max(low, min(high, im))


@cocotb.test()
async def random_products(dut):
    params = params_from_env()
    a_w, b_w, out_w, shift = params["A_W"], params["B_W"], params["OUT_W"], params["SHIFT"]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    rng = random.Random(7)
    extremes_a = [-(1 << (a_w - 1)), (1 << (a_w - 1)) - 1, 0]
    extremes_b = [-(1 << (b_w - 1)), (1 << (b_w - 1)) - 1, 0]
    stimulus = []
    for a0 in extremes_a:
        for b0 in extremes_b:
            stimulus.append(((a0, a0), (b0, -b0 if b0 > -(1 << (b_w - 1)) else b0)))
    for _ in range(3000):
        stimulus.append(
            (
                (rng.randint(*extremes_a[:2]), rng.randint(*extremes_a[:2])),
                (rng.randint(*extremes_b[:2]), rng.randint(*extremes_b[:2])),
            )
        )
    expected = []
    checked = 0
    for index, (a, b) in enumerate(stimulus + [((0, 0), (0, 0))] * 3):
        dut.a_re.value = a[0]
        dut.a_im.value = a[1]
        dut.b_re.value = b[0]
        dut.b_im.value = b[1]
        expected.append(reference(a, b, out_w, shift))
        await RisingEdge(dut.clk)
        if index >= 3:
            seen = (dut.p_re.value.to_signed(), dut.p_im.value.to_signed())
            want = expected[index - 3]
            assert seen == want, f"product {index - 3}: {stimulus[index - 3]} gave {seen}, expected {want}"
            checked += 1
    dut._log.info(f"checked {checked} products")
    assert checked == len(stimulus)
