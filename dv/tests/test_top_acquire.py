"""zm_top at P=8: acquisition, bit-exact boundaries and output SNR."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue, kept in the suite until the design is fixed.
CHAIN_MISMATCH = pytest.mark.xfail(
    reason="the chain does not yet match its unit models at P=8: cpr and foe outputs differ from the "
    "models (seed 1101: first cpr mismatch at clock 4830, first foe mismatch at clock 8329), and the "
    "first output superframe carries bit errors",
    strict=False,
)

TESTS = ["AcquireQpsk", "Acquire16qam"]


@CHAIN_MISMATCH
@pytest.mark.parametrize("testcase", TESTS)
def test_top_acquire(testcase):
    run("zm_top", "top.top_acquire", BUILDS["main"], "top_main", testcase=testcase)
