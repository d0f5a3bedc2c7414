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
    "at 0.24 Rs the pilot EVM after lock is above the 18.75 % loss-of-lock limit and the sequencer "
    "restarts at FRAME (cause EVM) before a whole output superframe: at +0.24 Rs the timing loop swings "
    "the synthesizer to +178 ppm on a 0 ppm channel and is still pulling back at lock (EVM 23 %, restart "
    "200 to 500 clocks after lock), at -0.24 Rs the restart comes 1.7 superframes after lock; all ten unit "
    "boundaries matched their models in the +0.24 Rs run"
)
KNOWN = {
    "FrequencyEdgeUp": FREQUENCY_EDGE,
    "FrequencyEdgeDown": FREQUENCY_EDGE,
    "FrequencySignChange": FREQUENCY_EDGE,
    "QuarterTurnSlips": (
        "the Y pilot of block 0 lies in the transition of the step on it and is not used, the step on "
        "block 1 adds a second quarter turn, and cpr flags the half turn at the next pilot as "
        "uncorrectable; the sequencer restarts at FRAME (cause SLIP) and the cut superframe is a "
        "framing error at the decoder"
    ),
    "InterpolatorSlipOnBlockBoundary": (
        "at 300 ppm cpr flags an uncorrectable slip (restart at FRAME, cause SLIP) before the "
        "interpolator slips, and sync then drops the frame found while the timing loop sits at its "
        "rail, so CAUSE reads FRAME from FOE when the slip counter moves"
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
