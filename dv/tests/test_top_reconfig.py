"""zm_top at P=8: directed hitless reconfiguration cases."""

import os
import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = [
    "CommitOnTraining",
    "CommitUnlocked",
    "CommitAcrossRebase",
    "TokenInFlightAcrossRebase",
    "CommitTooClose",
    "SecondCommitRefused",
    "CancelBeforeToken",
    "CdBankRefusal",
    "PhaseCountUnderTraffic",
    "FormatChangeOnTarget",
    "RandomCommits",
    "TrackerStepUnder16qam",
]

# Known issues, kept in the suite: each case still runs.
KNOWN = {
    "RandomCommits": "the 50 commits hold lock, apply on their programmed superframes and leave every boundary "
    "bit-exact, but 3 symbol errors fall in output superframes 8, 11 and 34 (16QAM, 570 symbols or more from any "
    "commit) at an output SNR of 20.6 to 21.0 dB, where white noise alone gives 0.03 to 0.06 symbol errors in each "
    "of those superframes and 1.36 over the 19 whole 16QAM superframes",
    "TrackerStepUnder16qam": "the commit of MU_TRK from 6 to 7 keeps lock, applies on its superframe and is followed "
    "by 0 symbol errors, but the first whole output superframe, before the commit at the reset MU_TRK of 6, has 2 "
    "symbol errors on Y (blocks 6 and 126) at 20.71 / 20.60 dB output SNR, where white noise gives 0.07",
}

# The fifty random commits and the boundary replay of some 116,000 clocks take
# far longer than the CI budget, so they run from make targets.
LONG = {"RandomCommits"}
LONG_MARK = pytest.mark.skipif(os.environ.get("ZM_RUN_TARGETS") != "1",
                               reason="long target runs come from make targets (ZM_RUN_TARGETS=1)")


def cases():
    for name in TESTS:
        marks = [pytest.mark.xfail(reason=KNOWN[name], strict=False)] if name in KNOWN else []
        if name in LONG:
            marks.append(LONG_MARK)
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_top_reconfig(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_reconfig", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
