"""zm_mon bring-up: capture, triggers, window and measurements, and the RAM macro models."""

import pytest

from zmdv.sim import BUILDS, run

FILELISTS = ("common/common.f", "mon/mon.f")


@pytest.mark.parametrize("build", ["main", "small", "mid"])
def test_mon_unit(build):
    run("zm_mon", "mon.mon_tb", {"P": BUILDS[build]["P"]}, f"mon_{build}", filelists=FILELISTS)


@pytest.mark.parametrize(
    "width, depth",
    [(512, 256), (256, 512), (1024, 128), (4096, 32), (32, 1024)],
    ids=["256x256-side", "256x256-stacked", "128x64", "64x256", "2048x39"],
)
def test_ram_macro_shapes(width, depth):
    run("zm_ram", "common.zm_ram_tb", {"WIDTH": width, "DEPTH": depth},
        f"ram_{width}x{depth}", filelists=("common/common.f",))
