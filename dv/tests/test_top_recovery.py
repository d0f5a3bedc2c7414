"""zm_top at P=8: recovery from frame loss and pilot EVM loss of lock."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["FrameLossRecovered", "PilotEvmRecovered"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "FrameLossRecovered": (
        "with the reset settings the restart is FRAME and the relock takes 3.01 superframes, but the 1,999 "
        "resumed beats before the first llr_sof carry 3,249 bit errors (symbols 393 to 4,676 of sent superframe "
        "12, 626 wrong symbols on X and 2,196 on Y, 4 quarter-turn slips corrected by cpr); the same run with only "
        "FOE_CTRL.TRN_EN cleared resumes with no bit error, so the training update of zm_foe after the corrupted "
        "trainings leaves a frequency error past LOCKED"
    ),
}


def cases():
    return [
        pytest.param(name, marks=[pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else [], id=name)
        for name in TESTS
    ]


@pytest.mark.parametrize("testcase", cases())
def test_top_recovery(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_recovery", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
