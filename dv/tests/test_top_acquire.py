"""zm_top at P=8: acquisition, bit-exact boundaries and output SNR.

Every case must lock within four superframes and match every unit model bit
for bit. QPSK must decode without a bit error. 16QAM at 20 dB makes a few
symbol errors from the noise alone, so its limit is the white-noise error
count at the float receiver's output SNR (same channel and seed) less the
0.4 dB that the accuracy target allows, exceeded with probability 1e-3.
"""

import time

import pytest

from top.top_acquire import SEEDS_16QAM_METRO, SEEDS_QPSK_METRO
from zmdv.sim import BUILDS, run

TESTS = [f"AcquireQpsk{seed}" for seed in SEEDS_QPSK_METRO] + [f"Acquire16qam{seed}" for seed in SEEDS_16QAM_METRO]

# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", cases())
def test_top_acquire(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_acquire", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
