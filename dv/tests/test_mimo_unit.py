"""zm_mimo unit checks."""

import pytest

from zmdv.sim import BUILDS, run


@pytest.mark.parametrize("build", ["main", "small"])
def test_mimo_unit(build):
    parameters = {key: BUILDS[build][key] for key in ("P", "NTAPS")}
    run(
        "zm_mimo",
        "mimo.mimo_tb",
        parameters,
        f"mimo_unit_{build}",
        filelists=("common/common.f", "mimo/mimo.f"),
    )
