"""zm_adapt FIR gradient on regressor lanes that do not overlap like zm_mimo's."""

import cocotb
import numpy as np

from zmdv.model import adapt

from .adapt_ver_tb import FIR_EN, Unit, blind_fir_expectation, compare_taps, fir_single_lane, single_lane_beat


@cocotb.test()
async def fir_cma_last_lane(dut):
    """One symbol and one X regressor on the last adaptation lane only: hxx moves at the regressor tap."""
    await fir_single_lane(dut, 15)


@cocotb.test()
async def fir_lane_pairing(dut):
    """Symbol on the last lane, regressor lane k nonzero on tap k only: the tap that moves names the lane used."""
    unit = Unit(dut)
    await unit.start(adapt_ctrl=FIR_EN)
    lane = unit.lanes - 1
    symbols, regs4 = single_lane_beat(unit, lane=lane, reg_lane=0, reg=(0, 0))
    for k in range(min(unit.lanes, unit.ntaps)):
        regs4[0][k, k] = 1000
    unit.beat(40, symbols, regs4)
    expected = blind_fir_expectation(unit, [(symbols, regs4)], 0)
    await unit.wait_until(80)
    loads = unit.loads_of("taps")
    assert len(loads) == 1, f"{len(loads)} tap loads, expected 1"
    base = adapt.acc_value(unit.reset_accumulators()[0])
    seen = np.argwhere(loads[0][2].reshape(4, -1) != base).tolist()
    want = np.argwhere(adapt.acc_value(expected[0][1]) != base).tolist()
    values = [(f, n, int(loads[0][2].reshape(4, -1)[f, n]), int(loads[0][3].reshape(4, -1)[f, n])) for f, n in seen]
    unit.log(f"error on lane {lane}: taps moved {values}, model {want} to "
             f"{[int(adapt.acc_value(expected[0][1])[f, n]) for f, n in want]}")
    compare_taps(loads[0], expected[0][1], expected[0][2], "lane pairing")
