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
