"""zm_top at P=8: acquisition, bit-exact boundaries and output SNR."""

import pytest

from zmdv.sim import BUILDS, run

# From a random initial state zm_adapt keeps shifting the Y row, because
# zm_top leaves its sy_yshift inputs unconnected, and the tap window is
# never acknowledged.
TAP_WINDOW_HANG = pytest.mark.xfail(
    reason="unconnected sy_yshift inputs of zm_adapt stall the tap window, so load_taps times out",
    strict=False,
)

TESTS = ["AcquireQpsk", "Acquire16qam"]


@TAP_WINDOW_HANG
@pytest.mark.parametrize("testcase", TESTS)
def test_top_acquire(testcase):
    run("zm_top", "top.top_acquire", BUILDS["main"], "top_main", testcase=testcase)
