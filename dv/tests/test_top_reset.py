"""zm_top at P=8: a two-clock reset in mid-traffic, started from a random initial state."""

import time

import pytest

from zmdv.sim import BUILDS, run

# The unit benches compare two initial states clock by clock. One state is
# enough here, because each run takes several minutes of model replay.
STATE_SEEDS = (11,)
MODULE = "top.top_reset_short"
CASE = "ShortResetMidTraffic"


@pytest.mark.parametrize("seed", STATE_SEEDS, ids=[f"state{seed}" for seed in STATE_SEEDS])
def test_top_short_reset(seed):
    start = time.time()
    try:
        run("zm_top", MODULE, BUILDS["main"], "top_main", testcase=CASE, seed=seed)
    finally:
        print(f"{CASE}, random state {seed}: wall time {time.time() - start:.0f} s", flush=True)
