"""zm_top at P=8: capture records and triggers, pilot SNR and EVM, training BER."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue, kept in the suite until the design is fixed. These cases
# start from an acquisition that test_top_acquire shows failing.
NEEDS_LOCK = pytest.mark.xfail(
    reason="needs the top-level lock that test_top_acquire shows failing (cpr and foe differ from their models)",
    strict=False,
)

UNLOCKED = ["CaptureRawHost", "CaptureRawLos", "CaptureRawCommit", "CaptureSymbolHost"]
LOCKED = ["CaptureSlip", "CaptureLol", "PilotSnrEvm", "TrainingBer"]


@pytest.mark.parametrize("testcase", UNLOCKED)
def test_top_mon_capture(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)


@NEEDS_LOCK
@pytest.mark.parametrize("testcase", LOCKED)
def test_top_mon_locked(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)
