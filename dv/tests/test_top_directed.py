"""zm_top at P=8: directed corner cases."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = [
    "DeskewIOnLanes",
    "DeskewQOnLanes",
    "PullInUp",
    "PullInDown",
    "TimingRangeEdgeUp",
    "TimingRangeEdgeDown",
    "TimingBeyondRange",
    "FrequencyEdgeUp",
    "FrequencyEdgeDown",
    "FrequencySignChange",
    "FrequencyEdgeUpBlind",
    "FrequencySignChangeBlind",
    "FrequencyRampThroughZero",
    "SwappedPolarization",
    "QuarterTurnSlips",
    "InterpolatorSlipOnBlockBoundary",
    "LosAllZero",
    "LosValidLow",
    "SaturatedInput",
]


# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", cases())
def test_top_directed(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_directed", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
