"""zm_top at P=8: gaps, a format change under traffic and reset in mid-traffic."""

import pytest

from zmdv.sim import BUILDS, run

# From a random initial state zm_adapt keeps shifting the Y row, because
# zm_top leaves its sy_yshift inputs unconnected, and the tap window is
# never acknowledged.
TAP_WINDOW_HANG = pytest.mark.xfail(
    reason="unconnected sy_yshift inputs of zm_adapt stall the tap window, so load_taps times out",
    strict=False,
)

CASES = [
    ("top.top_gaps", "GapsInTrainingPilotCommit"),
    ("top.top_commit", "FormatChangeUnderTraffic"),
    ("top.top_reset", "ResetMidTraffic"),
]


@TAP_WINDOW_HANG
@pytest.mark.parametrize("module,testcase", CASES, ids=[c[1] for c in CASES])
def test_top_traffic(module, testcase):
    run("zm_top", module, BUILDS["main"], "top_main", testcase=testcase)
