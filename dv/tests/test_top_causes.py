"""zm_top at P=8: the order of restart causes around a dead input, a weak input, a held slip and corrupted trainings."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["LosDeadInputBetweenGaps", "LosWeakInput", "SlipWhileMissCounted", "CorruptedTraining",
         "CorruptedTrainingThrice"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "CorruptedTraining": "a half-turn reference error from the corrupted training pulses cp_uncorrectable before "
                         "zm_mon opens the training check, so the lock ends with cause SLIP and no miss is counted",
    "CorruptedTrainingThrice": "the first corrupted training already ends the lock with cause SLIP, before any miss "
                               "is counted, so the restart with cause FRAME never comes",
}


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", cases())
def test_top_causes(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
