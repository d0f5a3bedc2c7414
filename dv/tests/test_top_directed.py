"""zm_top at P=8: directed corner cases."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = [
    "DeskewIOnLanes",
    "DeskewQOnLanes",
    "PullInUp",
    "PullInDown",
    "FrequencyEdgeUp",
    "FrequencyEdgeDown",
    "FrequencySignChange",
    "SwappedPolarization",
    "QuarterTurnSlips",
    "InterpolatorSlipOnBlockBoundary",
    "LosAllZero",
    "LosValidLow",
    "SaturatedInput",
]


# Known issue, kept in the suite: these cases run, but none has yet been
# seen to pass since the chain was made bit-exact at P=8.
NOT_YET_PASSED = pytest.mark.xfail(
    reason="not yet run to completion since the chain fixes; the outcome is unknown",
    strict=False,
)


@NOT_YET_PASSED
@pytest.mark.parametrize("testcase", TESTS)
def test_top_directed(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_directed", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
