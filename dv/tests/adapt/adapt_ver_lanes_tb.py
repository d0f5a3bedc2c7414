"""zm_adapt FIR gradient lane pairing on overlapping regressor lanes."""

import cocotb
import numpy as np

from zmdv.model import adapt

from .adapt_ver_tb import FIR_EN, Unit, blind_fir_expectation, compare_taps


def impulse_regressors(unit, sample, value=1000, part=0):
    """Regressors cut from sample lines that hold one nonzero sample, r(k, n) = line[2k + NTAPS - 1 - n]."""
    index = 2 * np.arange(unit.lanes)[:, None] + unit.ntaps - 1 - np.arange(unit.ntaps)[None, :]
    regs4 = []
    for number in range(4):
        line = np.zeros(2 * unit.lanes + unit.ntaps, dtype=np.int64)
        if number == part:
            line[sample] = value
        regs4.append(line[index])
    return regs4


async def lane_step(dut, unit, symbols, regs4, what):
    unit.beat(40, symbols, regs4)
    expected = blind_fir_expectation(unit, [(symbols, regs4)], 0)
    await unit.wait_until(80)
    loads = unit.loads_of("taps")
    assert len(loads) == 1, f"{len(loads)} tap loads, expected 1"
    base = adapt.acc_value(unit.reset_accumulators()[0])
    seen = np.argwhere(loads[0][2].reshape(4, -1) != base).tolist()
    want = np.argwhere(adapt.acc_value(expected[0][1]) != base).tolist()
    unit.log(f"{what}: taps moved {seen}, model {want}")
    assert want, "the stimulus moves no tap in the model"
    compare_taps(loads[0], expected[0][1], expected[0][2], what)


@cocotb.test()
async def fir_cma_last_lane(dut):
    """One symbol on the last lane and one X sample on its tap C - 2: hxx moves only at that tap."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN)
    lane = unit.lanes - 1
    symbols = [np.zeros(unit.p, dtype=np.int64) for _ in range(4)]
    symbols[0][lane] = 500
    regs4 = impulse_regressors(unit, 2 * lane + unit.ntaps - 1 - (unit.centre - 2))
    await lane_step(dut, unit, symbols, regs4, "last lane")


@cocotb.test()
async def fir_lane_pairing(dut):
    """One X sample seen by every lane at tap 2k + const and a different symbol per lane: each tap names its lane."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN)
    symbols = [np.zeros(unit.p, dtype=np.int64) for _ in range(4)]
    for k in range(unit.lanes):
        symbols[0][k] = 120 + 70 * k
        symbols[1][k] = -40 * k
    regs4 = impulse_regressors(unit, unit.centre + unit.lanes - 1)
    await lane_step(dut, unit, symbols, regs4, "lane pairing")
