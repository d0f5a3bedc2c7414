"""zm_top at P=8: directed hitless reconfiguration cases."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = [
    "CommitOnTraining",
    "CommitUnlocked",
    "CommitAcrossRebase",
    "TokenInFlightAcrossRebase",
    "CommitTooClose",
    "SecondCommitRefused",
    "CancelBeforeToken",
    "CdBankRefusal",
    "PhaseCountUnderTraffic",
    "FormatChangeOnTarget",
    "RandomCommits",
]

# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    return [
        pytest.param(name, marks=[pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else [], id=name)
        for name in TESTS
    ]


@pytest.mark.parametrize("testcase", cases())
def test_top_reconfig(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_reconfig", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
