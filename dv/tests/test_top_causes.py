"""zm_top at P=8: restart causes around dead, weak and slipping inputs and corrupted trainings, EVM limits and COMMIT strobes."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["LosDeadInputBetweenGaps", "LosWeakInput", "SlipWhileMissCounted", "CommitStrobeZero", "EvmShiftLowered",
         "EvmBeforeLock", "CorruptedTraining", "CorruptedTrainingThrice"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_top_causes(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
