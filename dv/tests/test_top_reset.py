"""zm_top at P=8: a two-clock reset in mid-traffic, started from a random initial state."""

import time

import pytest

from test_reset_units import START_TRIES, started_in_error
from zmdv.sim import BUILDS, build, run

# The unit benches compare two initial states clock by clock. One state is
# enough here, because each run takes several minutes of model replay.
STATE_SEEDS = (11,)
MODULE = "top.top_reset_short"
CASE = "ShortResetMidTraffic"


@pytest.mark.parametrize("first_seed", STATE_SEEDS, ids=[f"state{seed}" for seed in STATE_SEEDS])
def test_top_short_reset(first_seed):
    build_dir = build("zm_top", BUILDS["main"], "top_main")
    for seed in range(first_seed, first_seed + START_TRIES):
        start = time.time()
        try:
            run("zm_top", MODULE, BUILDS["main"], "top_main", testcase=CASE, seed=seed)
            return
        except (AssertionError, RuntimeError):
            # A checker that fails at time zero saw Verilator's random clk and
            # rst_n before the bench drove them, which is no run of the design.
            if not started_in_error(build_dir / f"run_top_main_{MODULE}_{CASE}_{seed}" / "sim.log"):
                raise
            print(f"{CASE}: random state {seed} trips a checker at time zero, taking the next seed", flush=True)
        finally:
            print(f"{CASE}, random state {seed}: wall time {time.time() - start:.0f} s", flush=True)
    raise AssertionError(f"{CASE}: every random state from {first_seed} tripped a checker at time zero")
