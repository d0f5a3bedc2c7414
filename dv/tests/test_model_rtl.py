"""Each unit's RTL against its transaction model, at the unit boundary."""

from pathlib import Path

import pytest

from zmdv.sim import BUILDS, ROOT, run

UNITS = ("ingress", "cdeq", "tr", "mimo", "adapt", "sync", "foe", "cpr", "demap", "mon")
PARAMS = {
    "ingress": ("P",),
    "cdeq": ("P",),
    "tr": ("P",),
    "mimo": ("P", "NTAPS"),
    "adapt": ("P", "NTAPS"),
    "sync": ("P",),
    "foe": ("P",),
    "cpr": ("P", "NPHASES"),
    "demap": ("P",),
    "mon": ("P",),
}


# units whose sources use modules of another unit
EXTRA_LISTS = {}
# enough clocks for one statistics period of ingress at P = 8, for
# several noise blocks and restarts of demap, so that beats meet each
# change of its scale, and for adapt to walk the sequencer states twice
# and then drive its rate sums to their limit and back
CLOCKS = {"ingress": 2600, "demap": 8000, "adapt": 2400}


def has_rtl(unit):
    return any(Path(ROOT / "rtl" / unit).glob("zm_*.v"))


# expected failures by (unit, build), with their reasons
KNOWN = {}


# units whose rules differ above P = 8, which are also checked at the mid build
ABOVE_P8 = ("adapt",)


def cases():
    for unit in UNITS:
        for build in ("main", "small") + (("mid",) if unit in ABOVE_P8 else ()):
            reason = KNOWN.get((unit, build))
            marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
            yield pytest.param(unit, build, marks=marks, id=f"{unit}-{build}")


@pytest.mark.parametrize("unit, build", cases())
def test_unit_against_model(unit, build):
    if not has_rtl(unit):
        pytest.fail(f"zm_{unit} has no RTL yet, so its model cannot be checked against it")
    params = {name: BUILDS[build][name] for name in PARAMS[unit]}
    run(
        f"zm_{unit}",
        "model_rtl_tb",
        params,
        f"model_{unit}_{build}",
        filelists=("common/common.f", f"{unit}/{unit}.f") + EXTRA_LISTS.get(unit, ()),
        extra_env={
            "ZM_MODEL_UNIT": unit,
            "ZM_MODEL_CLOCKS": str(CLOCKS.get(unit, 600)),
            "ZM_PARAMS": ",".join(f"{k}={v}" for k, v in BUILDS[build].items()),
        },
    )
