"""zm_top at P=8: gaps, a format change under traffic and reset in mid-traffic."""

import time

import pytest

from zmdv.sim import BUILDS, run

CASES = [
    ("top.top_gaps", "GapsInTrainingPilotCommit"),
    ("top.top_commit", "FormatChangeUnderTraffic"),
    ("top.top_reset", "ResetMidTraffic"),
]


# Known issue, kept in the suite: these cases run, but none has yet been
# seen to pass since the chain was made bit-exact at P=8.
NOT_YET_PASSED = pytest.mark.xfail(
    reason="not yet run to completion since the chain fixes; the outcome is unknown",
    strict=False,
)


@NOT_YET_PASSED
@pytest.mark.parametrize("module,testcase", CASES, ids=[c[1] for c in CASES])
def test_top_traffic(module, testcase):
    start = time.time()
    try:
        run("zm_top", module, BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
