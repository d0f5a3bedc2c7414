"""zm_mon against its transaction model: measurements, frequency split, capture and window."""

import pytest

from zmdv.sim import run

FILES = ("common/common.f", "mon/mon.f")


@pytest.mark.parametrize("p", [8, 64])
def test_mon_against_model(p):
    run("zm_mon", "mon.mon_ver_tb", {"P": p}, f"mon_ver_p{p}", filelists=FILES)
