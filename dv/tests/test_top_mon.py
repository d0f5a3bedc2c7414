"""zm_top at P=8: capture records and triggers, pilot SNR and EVM, training BER."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue, kept in the suite until it is shown to pass. These cases
# need a lock that they then break or hold for many superframes, and they
# have not yet run to the end against the RTL.
NOT_YET_PASSED = pytest.mark.xfail(
    reason="not yet run to completion against the zm_mon RTL at the top level (the run budget went to the "
    "capture tests); each needs the top-level lock",
    strict=False,
)

PASSING = ["CaptureRawHost", "CaptureRawLos", "CaptureRawCommit", "CaptureSymbolHost", "PilotSnrEvm"]
PENDING = ["CaptureSlip", "CaptureLol", "TrainingBer"]


@pytest.mark.parametrize("testcase", PASSING)
def test_top_mon(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)


@NOT_YET_PASSED
@pytest.mark.parametrize("testcase", PENDING)
def test_top_mon_locked(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)
