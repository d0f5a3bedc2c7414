"""Each unit through two-clock resets from random register state, against its model and across states."""

import json

import pytest

from test_model_rtl import CLOCKS, PARAMS, UNITS
from zmdv import boundary
from zmdv.sim import BUILD, BUILDS, build, run

# Two random initial states, one stimulus. Every output must be the same in
# both runs on every clock with the reset high, except a payload in a clock
# where its qualifier is low in both.
STATE_SEEDS = (101, 303)
STIMULUS_SEED = 5

QUALIFIER = dict(boundary.QUALIFIER)
QUALIFIER.update({
    "cd_win_rdata": "cd_win_ack",
    "ad_win_rdata": "ad_win_ack",
    "mo_win_rdata": "mo_win_ack",
    "prdata": "pready",
})

# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def differences(first, second):
    """(clock, output, value in each run) of every output that differs after the first reset."""
    outputs = first["outputs"]
    found = []
    released = False
    for clock, (one, two) in enumerate(zip(first["records"], second["records"])):
        if not one["rst_n"]:
            released = True
            continue
        if not released:
            continue
        for name in outputs:
            qualifier = QUALIFIER.get(name)
            if qualifier is not None and qualifier in one and not (one[qualifier] or two[qualifier]):
                continue
            if one[name] != two[name]:
                found.append((clock, name, one[name], two[name]))
    return found


def cases():
    return [pytest.param(unit, marks=[pytest.mark.xfail(reason=KNOWN[unit], strict=False)] if unit in KNOWN else [],
                         id=unit) for unit in UNITS]


@pytest.mark.parametrize("unit", cases())
def test_unit_short_reset(unit):
    params = {name: BUILDS["main"][name] for name in PARAMS[unit]}
    extra_env = {
        "ZM_MODEL_UNIT": unit,
        "ZM_MODEL_CLOCKS": str(CLOCKS.get(unit, 600)),
        "ZM_PARAMS": ",".join(f"{k}={v}" for k, v in BUILDS["main"].items()),
        "ZM_SEED": str(STIMULUS_SEED),
    }
    compare_states(unit, f"zm_{unit}", "reset_unit_tb", params, f"model_{unit}_main",
                   ("common/common.f", f"{unit}/{unit}.f"), extra_env)


def test_ctl_short_reset():
    compare_states("ctl", "zm_ctl", "ctl.ctl_reset_short", BUILDS["main"], "ctl_main", ("ctl/ctl.f",), {})


def compare_states(unit, toplevel, module, params, name, filelists, extra_env):
    """Run a bench from two random initial states and compare every output after reset."""
    build(toplevel, params, name, filelists)
    dumps, failures = [], []
    for seed in STATE_SEEDS:
        dump = BUILD / f"reset_{unit}_{seed}.json"
        if dump.exists():
            dump.unlink()
        print(f"{unit}: random state {seed}", flush=True)
        try:
            run(toplevel, module, params, name, filelists=filelists, seed=seed,
                extra_env=dict(extra_env, ZM_RESET_DUMP=str(dump)))
        except (AssertionError, RuntimeError) as error:
            failures.append(f"state {seed}: {error}")
        if dump.exists():
            dumps.append(json.loads(dump.read_text()))
    assert len(dumps) == len(STATE_SEEDS), f"{unit}: a run left no output records; {failures}"
    found = differences(*dumps)
    for clock, signal, one, two in found[:10]:
        print(f"{unit}: clock {clock}: {signal} is {one} from state {STATE_SEEDS[0]}, {two} from {STATE_SEEDS[1]}")
    names = sorted({signal for _, signal, _, _ in found})
    if found:
        failures.append(f"outputs that depend on the state before reset: {', '.join(names)} "
                        f"(first at clock {found[0][0]})")
    print(f"{unit}: {len(dumps[0]['records'])} clocks compared across two initial states, "
          f"{len(found)} differences", flush=True)
    assert not failures, "; ".join(failures)
