"""zm_sync unit checks."""

from zmdv.sim import BUILDS, run


def test_sync_unit():
    run(
        "zm_sync",
        "sync.sync_tb",
        {"P": BUILDS["main"]["P"]},
        "sync_unit_main",
        filelists=("common/common.f", "sync/sync.f"),
    )
