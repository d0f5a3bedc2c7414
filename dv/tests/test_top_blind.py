"""zm_top at P=8: blind acquisition, singularity, alignment offsets, late Y output and SOP rotation."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue: both SOP cases stay in the sequencer's FOE state because
# fo_lock never rises, while ADAPT converges (STATUS 0x1184).
SOP_NO_FO_LOCK = pytest.mark.xfail(
    reason="16QAM at 18 dB with 1 Mrad/s SOP rotation and 0.08 Rs offset: the sequencer stays in FOE "
    "(fo_lock never rises, CONVERGED and FOUND set), so there is no lock within 4 superframes",
    strict=False,
)

TESTS = ["BlindQpsk", "Blind16qam", "SingularRecovered", "YOutputLate", "SopAfterDgd", "SopBeforeDgd"]
OFFSETS = [f"AlignmentOffset{k}" for k in range(8)]
MARKS = {"SopAfterDgd": SOP_NO_FO_LOCK, "SopBeforeDgd": SOP_NO_FO_LOCK}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=MARKS.get(name, ())) for name in TESTS + OFFSETS])
def test_top_blind(testcase):
    run("zm_top", "top.top_blind", BUILDS["main"], "top_main", testcase=testcase)
