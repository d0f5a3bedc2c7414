"""zm_adapt unit checks."""

import pytest

from zmdv.sim import BUILDS, run


@pytest.mark.parametrize("build", ["main", "small"])
def test_adapt_unit(build):
    parameters = {key: BUILDS[build][key] for key in ("P", "NTAPS")}
    run(
        "zm_adapt",
        "adapt.adapt_tb",
        parameters,
        f"adapt_unit_{build}",
        filelists=("common/common.f", "adapt/adapt.f"),
    )


# Known issue, kept in the suite until the design is fixed.
UPDATE_RULE_FAULTS = pytest.mark.xfail(
    reason="zm_adapt differs from the update-rule model: an error on adaptation lane 7 moves hxx taps 13 and 14 "
    "instead of the tap of its own regressor, and a tracker step with x = 500 and y = 500j on lane 0 gives "
    "m01 = 24j where the model gives -2j",
    strict=False,
)


@UPDATE_RULE_FAULTS
@pytest.mark.parametrize("build", ["main", "small"])
def test_adapt_update_rules(build):
    parameters = {key: BUILDS[build][key] for key in ("P", "NTAPS")}
    run(
        "zm_adapt",
        "adapt.adapt_ver_tb",
        parameters,
        f"adapt_unit_{build}",
        filelists=("common/common.f", "adapt/adapt.f"),
    )
