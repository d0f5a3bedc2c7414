"""zm_foe unit checks."""

from zmdv.sim import BUILDS, run


def test_foe_unit():
    run(
        "zm_foe",
        "foe.foe_tb",
        {"P": BUILDS["main"]["P"]},
        "foe_unit_main",
        filelists=("common/common.f", "foe/foe.f"),
    )
