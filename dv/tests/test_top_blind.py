"""zm_top at P=8: blind acquisition, singularity, alignment offsets, late Y output and SOP rotation."""

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["BlindQpsk", "Blind16qam", "SingularRecovered", "YOutputLate", "SopAfterDgd", "SopBeforeDgd"]
OFFSETS = [f"AlignmentOffset{k}" for k in range(8)]


@pytest.mark.parametrize("testcase", TESTS + OFFSETS)
def test_top_blind(testcase):
    run("zm_top", "top.top_blind", BUILDS["main"], "top_main", testcase=testcase)
