"""zm_foe unit checks."""

import pytest

from zmdv.sim import BUILDS, run

TESTS = [
    "exact_derotation",
    "edge_and_sign_change",
    "lock_on_steady_phase",
    "lock_with_opposite_polarizations",
    "lock_with_y_near_a_quarter",
    "lock_holds_through_noisy_pilots",
    "first_training_symbol_unpaired",
    "corrupted_trainings_leave_the_word",
    "aid_pulls_in_without_trainings",
    "reset_mid_loop",
    "clear_mid_loop",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_foe_unit(testcase):
    run(
        "zm_foe",
        "foe.foe_tb",
        {"P": BUILDS["main"]["P"]},
        "foe_unit_main",
        filelists=("common/common.f", "foe/foe.f"),
        testcase=testcase,
    )


# the frequency aid scales with P, so it is also checked on the P=16 and P=64 builds
@pytest.mark.parametrize("build", ["mid", "default"])
def test_foe_aid(build):
    run(
        "zm_foe",
        "foe.foe_tb",
        {"P": BUILDS[build]["P"]},
        f"foe_unit_{build}",
        filelists=("common/common.f", "foe/foe.f"),
        testcase="aid_pulls_in_without_trainings",
    )
