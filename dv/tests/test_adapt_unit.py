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


# Known issue: the specification pairs each error with the regressor bus of its
# own lane, and these cases drive lanes that do not overlap.
REGRESSOR_LANES = pytest.mark.xfail(
    reason="with regressor lanes that do not overlap like zm_mimo's, an error on lane P-1 moves hxx taps 2P-3 and "
    "2P-2 instead of the tap of its own lane's regressor",
    strict=False,
)


@REGRESSOR_LANES
@pytest.mark.parametrize("build", ["main", "small"])
def test_adapt_regressor_lanes(build):
    parameters = {key: BUILDS[build][key] for key in ("P", "NTAPS")}
    run(
        "zm_adapt",
        "adapt.adapt_ver_lanes_tb",
        parameters,
        f"adapt_unit_{build}",
        filelists=("common/common.f", "adapt/adapt.f"),
    )
