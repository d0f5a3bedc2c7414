"""zm_ingress unit tests: deskew and reset, skew changes, residuals and AGC settling."""

import pytest

from zmdv.sim import run

INGRESS = ("common/common.f", "ingress/ingress.f")


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_ingress_deskew_and_reset(p):
    run("zm_ingress", "ingress.ingress_unit_tb", {"P": p}, f"ingress_unit_p{p}", filelists=INGRESS,
        testcase="deskew_and_reset")


@pytest.mark.parametrize("p", [4, 8, 16, 64])
def test_ingress_skew_change(p):
    run("zm_ingress", "ingress.ingress_unit_tb", {"P": p}, f"ingress_unit_p{p}", filelists=INGRESS,
        testcase="skew_change")


def test_ingress_residuals():
    run("zm_ingress", "ingress.ingress_unit_tb", {"P": 8}, "ingress_unit_p8", filelists=INGRESS,
        testcase="residual_bounds")


def test_ingress_agc_settling():
    run("zm_ingress", "ingress.ingress_unit_tb", {"P": 8}, "ingress_unit_p8", filelists=INGRESS,
        testcase="agc_saturated")
