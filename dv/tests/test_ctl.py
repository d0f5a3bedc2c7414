"""zm_ctl unit tests."""

import pytest

from zmdv.sim import BUILDS, run

FILELISTS = ("ctl/ctl.f",)


@pytest.mark.parametrize("build", ["main", "small", "mid", "default"])
def test_ctl_apb(build):
    run("zm_ctl", "ctl.ctl_apb", BUILDS[build], f"ctl_{build}", filelists=FILELISTS)


@pytest.mark.parametrize("build", ["main", "mid", "default"])
def test_ctl_commit(build):
    run("zm_ctl", "ctl.ctl_commit", BUILDS[build], f"ctl_{build}", filelists=FILELISTS)


@pytest.mark.parametrize("build", ["main", "default"])
def test_ctl_seq(build):
    run("zm_ctl", "ctl.ctl_seq", BUILDS[build], f"ctl_{build}", filelists=FILELISTS)
