"""zm_top at P=8: blind acquisition, singularity, alignment offsets, late Y output and SOP rotation."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue: at 1 Mrad/s SOP rotation the sequencer stays in FOE. The same
# channel without rotation, or with a tenth of the rate, locks and passes,
# while 22 dB SNR or a 0.05 Rs offset still fails, so the rotation breaks the
# pilot lock rule of zm_foe behind the tracking loops of zm_adapt.
SOP_NO_FO_LOCK = pytest.mark.xfail(
    reason="with 1 Mrad/s SOP rotation the sequencer stays in FOE: fo_lock never rises while CONVERGED and "
    "FOUND are set (STATUS 0x1184), so there is no lock within 4 superframes",
    strict=False,
)

TESTS = ["BlindQpsk", "Blind16qam", "SingularRecovered", "YOutputLate", "SopAfterDgd", "SopBeforeDgd"]
OFFSETS = [f"AlignmentOffset{k}" for k in range(8)]
SOP_LOST_IN_DD = pytest.mark.xfail(
    reason="with 1 Mrad/s SOP rotation after the DGD the sequencer passes FOE and CPR but stays in DD: mo_lol "
    "rises and fo_lock, cp_lock and CONVERGED fall (STATUS 0x01C7), so there is no lock within 4 superframes",
    strict=False,
)
MARKS = {"SopAfterDgd": SOP_LOST_IN_DD, "SopBeforeDgd": SOP_NO_FO_LOCK}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=MARKS.get(name, ())) for name in TESTS + OFFSETS])
def test_top_blind(testcase):
    run("zm_top", "top.top_blind", BUILDS["main"], "top_main", testcase=testcase)
