"""zm_top at P=8: restart causes around dead, weak and slipping inputs and corrupted trainings, EVM limits and COMMIT strobes.

The single corrupted training also runs at P=4.
"""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["LosDeadInputBetweenGaps", "LosWeakInput", "SlipWhileMissCounted", "CommitStrobeZero", "EvmShiftLowered",
         "EvmBeforeLock", "CorruptedTraining", "CorruptedTraining6311", "CorruptedTraining6312",
         "CorruptedTrainingThrice"]
SMALL_TESTS = ["CorruptedTraining", "CorruptedTraining6311", "CorruptedTraining6312"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {}
KNOWN_SMALL = {}


def cases(names, known):
    for name in names:
        marks = [pytest.mark.xfail(reason=known[name], strict=False)] if name in known else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases(TESTS, KNOWN)))
def test_top_causes(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")


@pytest.mark.parametrize("testcase", list(cases(SMALL_TESTS, KNOWN_SMALL)))
def test_top_causes_small(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["small"], "top_small", testcase=testcase)
    finally:
        print(f"{testcase} at P=4: wall time {time.time() - start:.0f} s")
