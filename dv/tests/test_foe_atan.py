"""zm_foe_atan against the foe model's CORDIC."""

from zmdv.sim import run


def test_foe_atan():
    run("zm_foe_atan", "foe.foe_atan_tb", {}, "foe_atan", filelists=("common/common.f", "foe/foe.f"))
