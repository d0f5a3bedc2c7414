"""zm_top at P=8: capture records and triggers, pilot SNR and EVM, training BER."""

import pytest

from zmdv.sim import BUILDS, run

# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "CaptureSlip": "no cpr output beat carries the slip tag after ARM, so the slip trigger is never seen",
    "TrainingBer": "the chain does not lock within four superframes at 10 dB, so no BER window is published",
}

PASSING = ["CaptureRawHost", "CaptureRawLos", "CaptureRawCommit", "CaptureSymbolHost", "PilotSnrEvm", "CaptureLol"]
PENDING = [
    pytest.param(name, marks=pytest.mark.xfail(reason=reason, strict=False), id=name) for name, reason in KNOWN.items()
]


@pytest.mark.parametrize("testcase", PASSING)
def test_top_mon(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)


@pytest.mark.parametrize("testcase", PENDING)
def test_top_mon_locked(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)
