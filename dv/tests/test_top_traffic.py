"""zm_top at P=8: gaps, a format change under traffic and reset in mid-traffic."""

import time

import pytest

from zmdv.sim import BUILDS, run

CASES = [
    ("top.top_gaps", "GapsInTrainingPilotCommit"),
    ("top.top_commit", "FormatChangeUnderTraffic"),
    ("top.top_reset", "ResetMidTraffic"),
]


# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    for module, testcase in CASES:
        marks = [pytest.mark.xfail(reason=KNOWN[testcase], strict=False)] if testcase in KNOWN else []
        yield pytest.param(module, testcase, marks=marks, id=testcase)


@pytest.mark.parametrize("module,testcase", cases())
def test_top_traffic(module, testcase):
    start = time.time()
    try:
        run("zm_top", module, BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
