"""zm_top at P=8: capture records and triggers, pilot SNR and EVM, training BER."""

import pytest

from zmdv.sim import BUILDS, run

CASES = ["CaptureRawHost", "CaptureRawLos", "CaptureRawCommit", "CaptureSymbolHost", "CaptureSlip", "PilotSnrEvm",
         "CaptureLol", "TrainingBer"]


@pytest.mark.parametrize("testcase", CASES)
def test_top_mon(testcase):
    run("zm_top", "top.top_mon", BUILDS["main"], "top_main", testcase=testcase)
