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


# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "FrequencyEdgeUp": (
        "at +0.24 Rs the receiver locks after 2.79 superframes and restarts at FRAME with cause EVM about "
        "1.25 superframes later, before a whole output superframe; the synthesizer stays within 10 ppm of "
        "the 0 ppm channel (it swung to +178 ppm before the timing preset), so the loss is not in timing"
    ),
    "FrequencySignChange": "locks at +0.24 Rs first, which fails as FrequencyEdgeUp does",
    "QuarterTurnSlips": (
        "cpr sees no slip candidate at a 50 degree step, because the search turns gradually across its "
        "window, so it corrects every symbol back to the previous reference: symbols between that "
        "reference and the step leave rotated (3 before the step at 16,330, 62 and 31 before the steps "
        "next to the pilots of blocks 2 and 254); lock holds"
    ),
}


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
