"""zm_top at P=8: recovery from frame loss and pilot EVM loss of lock."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["FrameLossRecovered", "PilotEvmRecovered"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {}


def cases():
    return [
        pytest.param(name, marks=[pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else [], id=name)
        for name in TESTS
    ]


@pytest.mark.parametrize("testcase", cases())
def test_top_recovery(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_recovery", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
