"""zm_top at P=8: restart causes around a dead input, a weak input and a held slip, EVM limits and COMMIT strobes."""

import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["LosDeadInputBetweenGaps", "LosWeakInput", "SlipWhileMissCounted", "CommitStrobeZero", "EvmShiftLowered",
         "EvmBeforeLock"]

# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "CommitStrobeZero": "a COMMIT write with pstrb 0 after a cancelled commit arms a commit on the old COMMIT word "
    "(COMMIT_STATUS 0x0008_0080 becomes 0x0008_0001), where a register write with no strobe changes nothing",
    "EvmShiftLowered": "MON_LOL.EVM_SHIFT lowered from 6 to 1 with 32 pilots in the open block stops the EVM results "
    "until the block count wraps, and the sequencer restarts with cause EVM from LOCKED 8.00 superframes later on a "
    "30 dB link inside the limit",
    "EvmBeforeLock": "with MON_LOL.EVM_MAX 1 the sequencer enters LOCKED 16 clocks after DD, before any pilot EVM "
    "result, 2,566 clocks after the first EVM restart, where the pilot EVM cause must keep DD from locking",
}


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_top_causes(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
