"""zm_top at P=8: gaps, a format change under traffic and reset in mid-traffic."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue, kept in the suite until the design is fixed. These cases
# start from an acquisition that test_top_acquire shows failing, so they are
# not run until it passes.
CHAIN_MISMATCH = pytest.mark.xfail(
    reason="depends on the acquisition that test_top_acquire shows failing: cpr and foe outputs differ "
    "from their models and the 16QAM lock drops back to frame search",
    run=False,
    strict=False,
)

CASES = [
    ("top.top_gaps", "GapsInTrainingPilotCommit"),
    ("top.top_commit", "FormatChangeUnderTraffic"),
    ("top.top_reset", "ResetMidTraffic"),
]


@CHAIN_MISMATCH
@pytest.mark.parametrize("module,testcase", CASES, ids=[c[1] for c in CASES])
def test_top_traffic(module, testcase):
    run("zm_top", module, BUILDS["main"], "top_main", testcase=testcase)
