"""Shared modules against Python references."""

import pytest

from zmdv.sim import run

COMMON = ("common/common.f",)


@pytest.mark.parametrize(
    "toplevel, parameters",
    [
        ("zm_cmul", {"A_W": 12, "B_W": 16, "OUT_W": 12, "SHIFT": 14}),
        ("zm_cmul", {"A_W": 12, "B_W": 12, "OUT_W": 14, "SHIFT": 10}),
        ("zm_sincos", {}),
        ("zm_recip", {"IN_W": 24, "OUT_W": 16, "FRAC": 32}),
        ("zm_lfsr", {"NBITS": 128}),
        ("zm_commit_stage", {"WIDTH": 5, "LAT": 3, "RESET_VALUE": 9}),
        ("zm_ram", {"WIDTH": 32, "DEPTH": 64}),
    ],
)
def test_common(toplevel, parameters):
    name = "common_" + toplevel + "_" + "_".join(str(v) for v in parameters.values())
    run(toplevel, f"common.{toplevel}_tb", parameters, name, filelists=COMMON)
