"""zm_top at P=8: restart causes around dead, weak and slipping inputs and corrupted trainings, EVM limits and COMMIT strobes.

The single corrupted training also runs at P=4, and in 16QAM with the adaptation owning the taps.
"""

import os
import time

import pytest

from zmdv.sim import BUILDS, run

TESTS = ["LosDeadInputBetweenGaps", "LosWeakInput", "SlipWhileMissCounted", "CommitStrobeZero", "EvmShiftLowered",
         "EvmBeforeLock", "CorruptedTraining", "CorruptedTraining6311", "CorruptedTraining6312",
         "CorruptedTrainingThrice"]
SMALL_TESTS = ["CorruptedTraining", "CorruptedTraining6311", "CorruptedTraining6312"]
# 16QAM at 20 dB acquired blind: a corrupted training, its intact control and a slip before a training.
# About 50 s of CPU each, so CI runs seed 6321 of the corrupted training and of the slip, and make targets
# runs the rest.
BLIND_TESTS = [f"{name}Seed{seed}" for seed in (6321, 6322)
               for name in ("CorruptedTraining16qam", "IntactTraining16qam", "SlipBeforeTraining16qam")]
BLIND_CI = ["CorruptedTraining16qamSeed6321", "SlipBeforeTraining16qamSeed6321"]
LONG = pytest.mark.skipif(os.environ.get("ZM_RUN_TARGETS") != "1",
                          reason="long target runs come from make targets (ZM_RUN_TARGETS=1)")

# Known issues, kept in the suite: each case still runs.
KNOWN = {}
KNOWN_SMALL = {}
KNOWN_BLIND = {}


def cases(names, known):
    for name in names:
        marks = [pytest.mark.xfail(reason=known[name], strict=False)] if name in known else []
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases(TESTS, KNOWN)))
def test_top_causes(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")


@pytest.mark.parametrize("testcase", list(cases(SMALL_TESTS, KNOWN_SMALL)))
def test_top_causes_small(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["small"], "top_small", testcase=testcase)
    finally:
        print(f"{testcase} at P=4: wall time {time.time() - start:.0f} s")


def blind_cases():
    for param in cases(BLIND_TESTS, KNOWN_BLIND):
        name = param.values[0]
        marks = list(param.marks) + ([] if name in BLIND_CI else [LONG])
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(blind_cases()))
def test_top_causes_blind(testcase):
    start = time.time()
    try:
        run("zm_top", "top.top_causes", BUILDS["main"], "top_main", testcase=testcase)
    finally:
        print(f"{testcase}: wall time {time.time() - start:.0f} s")
