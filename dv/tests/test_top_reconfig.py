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
    "RandomCommits": "lock is lost after the second commit: the first commit (superframe 6, QPSK to 16QAM, "
    "step sizes 0x6a97 with MU_TRK 8 to 6, 16 test phases) lets the CMA-driven tracker and rotation loops swing "
    "the gain of each output between 0.64 and 1.22 in 16QAM (standard deviation 7.5 and 8.8 %, against 2.3 and "
    "2.0 % at MU_TRK 8 in Blind16qam), and in superframe 7 the cpr phase of Y runs away from beat 28 until a pilot "
    "finds a half-turn error at beat 56, so the sequencer restarts from FRAME (CAUSE 0x00010083)",
    "TrackerStepUnder16qam": "a commit of MU_TRK from 8 to 6 alone, in 16QAM at 22 dB, keeps lock and widens the "
    "spread of the output gains of the tracker and rotation matrices only from 0.2 to 0.5 % (mean 0.978 to 0.968), "
    "but one symbol error (X, block 242 of the fifth output superframe) falls after the commit, where 0.02 to 0.03 "
    "per superframe are expected from white noise",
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
