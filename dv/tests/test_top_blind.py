"""zm_top at P=8: blind acquisition, singularity, alignment offsets, late Y output and SOP rotation."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue: at 1 Mrad/s SOP rotation the receiver passes FOE and CPR but
# loses the frequency, phase and tap convergence again in DD. The same
# channel without rotation, or with a tenth of the rate, locks and passes.
SOP_LOST_IN_DD_AFTER = pytest.mark.xfail(
    reason="with 1 Mrad/s SOP rotation after the DGD the sequencer passes FOE and CPR but stays in DD: mo_lol "
    "rises and fo_lock, cp_lock and CONVERGED fall (STATUS 0x01C7), so there is no lock within 4 superframes",
    strict=False,
)
SOP_LOST_IN_DD_BEFORE = pytest.mark.xfail(
    reason="with 1 Mrad/s SOP rotation before the DGD the sequencer passes FOE and CPR but stays in DD: "
    "fo_lock, cp_lock and CONVERGED fall (STATUS 0x0187), so there is no lock within 4 superframes",
    strict=False,
)

TESTS = ["BlindQpsk", "Blind16qam", "SingularRecovered", "YOutputLate", "SopAfterDgd", "SopBeforeDgd"]
OFFSETS = [f"AlignmentOffset{k}" for k in range(8)]
MARKS = {"SopAfterDgd": SOP_LOST_IN_DD_AFTER, "SopBeforeDgd": SOP_LOST_IN_DD_BEFORE}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=MARKS.get(name, ())) for name in TESTS + OFFSETS])
def test_top_blind(testcase):
    run("zm_top", "top.top_blind", BUILDS["main"], "top_main", testcase=testcase)
