"""zm_top at P=8: blind acquisition, singularity, alignment offsets, late Y output and SOP rotation."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue: at 1 Mrad/s SOP rotation the receiver locks (after 3.05
# superframes on either side of the DGD), but no whole output superframe
# arrives in the next three. With the rotation after the DGD the sequencer
# leaves LOCKED within a superframe on a pilot-EVM loss of lock.
SOP_NO_OUTPUT = pytest.mark.xfail(
    reason="with 1 Mrad/s SOP rotation the receiver locks after 3.05 superframes, but no whole output "
    "superframe follows (after the DGD, a pilot-EVM loss of lock within a superframe)",
    strict=False,
)

TESTS = ["BlindQpsk", "Blind16qam", "SingularRecovered", "YOutputLate", "SopAfterDgd", "SopBeforeDgd"]
OFFSETS = [f"AlignmentOffset{k}" for k in range(8)]
MARKS = {"SopAfterDgd": SOP_NO_OUTPUT, "SopBeforeDgd": SOP_NO_OUTPUT}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=MARKS.get(name, ())) for name in TESTS + OFFSETS])
def test_top_blind(testcase):
    run("zm_top", "top.top_blind", BUILDS["main"], "top_main", testcase=testcase)
