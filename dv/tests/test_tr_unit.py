"""zm_tr unit tests: delay and reset, pull-in and forced slips."""

import pytest

from zmdv.sim import run

TR = ("common/common.f", "tr/tr.f")


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_tr_delay_and_reset(p):
    run("zm_tr", "tr.tr_unit_tb", {"P": p}, f"tr_unit_p{p}", filelists=TR, testcase="delay_and_reset")


@pytest.mark.parametrize("offset", [200, -200])
def test_tr_pull_in(offset):
    run("zm_tr", "tr.tr_unit_tb", {"P": 8}, "tr_unit_p8", filelists=TR, testcase="pull_in",
        extra_env={"TR_OFFSET_PPM": str(offset)})


@pytest.mark.parametrize("offset", [20, -20])
def test_tr_pull_in_p64(offset):
    run("zm_tr", "tr.tr_unit_tb", {"P": 64}, "tr_unit_p64", filelists=TR, testcase="pull_in",
        extra_env={"TR_OFFSET_PPM": str(offset)})


def test_tr_forced_slip():
    run("zm_tr", "tr.tr_unit_tb", {"P": 8}, "tr_unit_p8", filelists=TR, testcase="forced_slip")
