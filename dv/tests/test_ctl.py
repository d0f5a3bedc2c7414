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


# Simulator seeds of the random initial values, fixed before any run
STROBE_ZERO_SEEDS = list(range(1, 9))
# Known issues, kept in the suite as expected failures on the seeds that show them.
STROBE_ZERO_KNOWN = {}


def strobe_zero_cases():
    for seed in STROBE_ZERO_SEEDS:
        reason = STROBE_ZERO_KNOWN.get(seed)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        yield pytest.param(seed, marks=marks, id=str(seed))


@pytest.mark.parametrize("seed", strobe_zero_cases())
def test_ctl_strobe_zero(seed):
    run("zm_ctl", "ctl.ctl_apb", BUILDS["main"], "ctl_main", filelists=FILELISTS, testcase="strobe_zero_writes",
        seed=seed)
