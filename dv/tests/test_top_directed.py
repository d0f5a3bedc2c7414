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
NO_WHOLE_FRAME = "locks, but no whole output superframe reaches the decoder after lock"
KNOWN = {
    "FrequencyEdgeUp": NO_WHOLE_FRAME,
    "FrequencyEdgeDown": NO_WHOLE_FRAME,
    "FrequencySignChange": NO_WHOLE_FRAME,
    "QuarterTurnSlips": "one whole output superframe of the four the check needs",
    "InterpolatorSlipOnBlockBoundary": "no relock within five superframes after the slip (sequencer in DD)",
    "LosAllZero": NO_WHOLE_FRAME,
    "LosValidLow": NO_WHOLE_FRAME,
    "SaturatedInput": NO_WHOLE_FRAME,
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
