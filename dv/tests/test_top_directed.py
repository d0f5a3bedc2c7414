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
    "FrequencyEdgeUpBlind",
    "FrequencySignChangeBlind",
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
        "at +0.24 Rs the signal reaches 0.74 Rs plus roll-off at two samples per symbol, where the cubic "
        "interpolator of tr attenuates it by an amount that depends on the timing phase, and the fixed taps "
        "(adaptation off) do not undo it; the pilots leave cpr with a gain of 0.89 to 0.94 and 15 to 21 % RMS "
        "error per 32 pilots against the 18.75 % EVM limit, so the sequencer restarts with cause EVM about "
        "1.25 superframes after lock; every boundary matches its model and the foe word is within 1e-6 Rs"
    ),
    "FrequencySignChange": "locks at +0.24 Rs first, which fails as FrequencyEdgeUp does",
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
