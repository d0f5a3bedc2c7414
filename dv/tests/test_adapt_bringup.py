"""zm_adapt bring-up: CMA convergence on a simple 2x2 channel at the unit level."""

import pytest

from zmdv.sim import BUILDS, run


@pytest.mark.parametrize("build", ["main"])
def test_adapt_bringup(build):
    parameters = {key: BUILDS[build][key] for key in ("P", "NTAPS")}
    run(
        "zm_adapt",
        "adapt.adapt_bringup",
        parameters,
        f"adapt_unit_{build}",
        filelists=("common/common.f", "adapt/adapt.f"),
    )
