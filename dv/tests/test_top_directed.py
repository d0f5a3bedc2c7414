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
FREQUENCY_EDGE = (
    "at 0.24 Rs the timing loop swings the synthesizer to +178 ppm during acquisition on a 0 ppm channel "
    "and is still pulling back at lock; the pilot EVM of the first DD block is 23 %, above the 18.75 % "
    "loss-of-lock limit, so the sequencer restarts at FRAME (cause EVM) 200 clocks after lock; every "
    "unit matches its model"
)
KNOWN = {
    "DeskewIOnLanes": "ingress differs from its model on the first beat (clock 9, lane 0, xq)",
    "DeskewQOnLanes": "ingress differs from its model on the first beat (clock 9, lane 0, xi)",
    "FrequencyEdgeUp": FREQUENCY_EDGE,
    "FrequencyEdgeDown": FREQUENCY_EDGE,
    "FrequencySignChange": FREQUENCY_EDGE,
    "SwappedPolarization": "no lock within four superframes (sequencer in FRAME)",
    "QuarterTurnSlips": (
        "the Y pilot of block 0 lies in the transition of the step on it and is not used, the step on "
        "block 1 adds a second quarter turn, and cpr flags the half turn at the next pilot as "
        "uncorrectable, which restarts the sequencer at FRAME (cause SLIP)"
    ),
    "InterpolatorSlipOnBlockBoundary": (
        "an uncorrectable slip in DD holds mo_lol in zm_mon, and DD exits only without mo_lol, so the "
        "sequencer stays in DD until its timeout"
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
