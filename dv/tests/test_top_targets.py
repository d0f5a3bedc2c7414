"""zm_top: the stated accuracy, acquisition and cycle-slip targets, at P=8 unless a case names its build."""

import os
from concurrent.futures import ThreadPoolExecutor
from functools import partial

import pytest

from zmdv.sim import BUILDS, run

ACQUISITION_SEEDS = [8200 + k for k in range(20)]
ACQUISITION_P64_SEEDS = [8400 + k for k in range(20)]
SLIP_SEEDS = [8301, 8302, 8303, 8304]
ACCURACY_SEEDS = [8102, 8103, 8104, 7001]
ACCURACY_BUILD_SEEDS = [8111, 8112, 8113, 8114]
# one seed of the accuracy channel at the small build runs in CI, the rest from make targets
ACCURACY_SMALL_CI_SEED = 8111

# Known issues of the slip seeds, kept in the suite as expected failures.
SLIP_MISS = {}
# The 20 acquisition runs and the 10^6-symbol runs take far longer than the
# CI budget, so they run from their own make target (make targets).
LONG = pytest.mark.skipif(os.environ.get("ZM_RUN_TARGETS") != "1",
                          reason="long target runs come from make targets (ZM_RUN_TARGETS=1)")


def test_top_accuracy():
    run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase="AccuracyTarget")


@LONG
@pytest.mark.parametrize("seed", ACCURACY_SEEDS)
def test_top_accuracy_seeds(seed):
    run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase=f"AccuracySeed{seed}")


@pytest.mark.parametrize("seed", [ACCURACY_SMALL_CI_SEED])
def test_top_accuracy_small(seed):
    run("zm_top", "top.top_targets", BUILDS["small"], "top_small", testcase=f"AccuracyBuild{seed}")


@LONG
@pytest.mark.parametrize("seed", [s for s in ACCURACY_BUILD_SEEDS if s != ACCURACY_SMALL_CI_SEED])
def test_top_accuracy_small_seeds(seed):
    run("zm_top", "top.top_targets", BUILDS["small"], "top_small", testcase=f"AccuracyBuild{seed}")


# Known issue of the accuracy channel at P=64, kept as an expected failure.
ACCURACY_P64_MISS = {
    8112: "the Y output reads 16.67 dB in the last whole superframe, 2.2 superframes after the lock, "
          "below the 16.8 dB of the target",
}


def accuracy_p64_cases():
    for seed in ACCURACY_BUILD_SEEDS:
        reason = ACCURACY_P64_MISS.get(seed)
        marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
        yield pytest.param(seed, marks=marks, id=str(seed))


# The P=64 build takes about 1,200 s of CPU, so its accuracy runs come from make targets only.
@LONG
@pytest.mark.p64top
@pytest.mark.parametrize("seed", list(accuracy_p64_cases()))
def test_top_accuracy_p64(seed):
    run("zm_top", "top.top_targets", BUILDS["default"], "top_default", testcase=f"AccuracyBuild{seed}")


def run_seed(build, case, seed):
    """Run one seed of a target case; return the seed and its failure, or None."""
    try:
        run("zm_top", "top.top_targets", BUILDS[build], f"top_{build}", testcase=f"{case}{seed}")
    except AssertionError as error:
        return seed, str(error)
    return seed, None


def run_seeds(build, case, seeds):
    """Run every seed of a target case on one build, ZM_TARGET_JOBS (2 by default) at a time."""
    workers = int(os.environ.get("ZM_TARGET_JOBS", "2"))
    with ThreadPoolExecutor(workers) as pool:
        return list(pool.map(partial(run_seed, build, case), seeds))


@LONG
def test_top_acquisition_19_of_20():
    results = run_seeds("main", "AcquireSeed", ACQUISITION_SEEDS)
    missed = [seed for seed, error in results if error]
    for seed, error in results:
        print(f"seed {seed}: {'no lock within four superframes: ' + error if error else 'locked'}")
    print(f"missed {len(missed)} of the {len(ACQUISITION_SEEDS)} seeded channels: {missed}")
    assert len(missed) <= 1


# The acquisition target on the accuracy channel without CD at the default build. Its
# workers share one P=64 build (ZM_TARGET_JOBS, 2 by default).
@LONG
@pytest.mark.p64top
def test_top_acquisition_p64_19_of_20():
    results = run_seeds("default", "AcquireAccuracy", ACQUISITION_P64_SEEDS)
    missed = [seed for seed, error in results if error]
    for seed, error in results:
        print(f"seed {seed}: {'missed: ' + error if error else 'locked within four superframes, no restart'}")
    print(f"missed {len(missed)} of the {len(ACQUISITION_P64_SEEDS)} seeded accuracy channels at P=64: {missed}")
    assert len(missed) <= 1


RESET_P64_SEEDS = [8500 + k for k in range(20)]


# One seed of the target below runs in CI, beside the P=64 smoke test.
@pytest.mark.p64top
def test_top_reset_accuracy_p64_ci():
    run("zm_top", "top.top_targets", BUILDS["default"], "top_default", testcase="ResetAccuracy8511")


# The accuracy and acquisition targets on the whole accuracy channel, CD included, at the default build and
# from reset. At most one seed may miss the lock or its hold, and every seed that holds must meet the
# accuracy bounds. Workers share one P=64 build (ZM_TARGET_JOBS, 2 by default).
@LONG
@pytest.mark.p64top
def test_top_reset_accuracy_p64():
    results = run_seeds("default", "ResetAccuracy", RESET_P64_SEEDS)
    acquisition = [seed for seed, error in results if error and "accuracy:" not in error]
    accuracy = [seed for seed, error in results if error and "accuracy:" in error]
    for seed, error in results:
        print(f"seed {seed}: {'missed: ' + error if error else 'locked within four superframes, held, accurate'}")
    print(f"acquisition missed on {len(acquisition)} of {len(RESET_P64_SEEDS)} seeds: {acquisition}; "
          f"accuracy missed on {accuracy}")
    assert len(acquisition) <= 1 and not accuracy


def slip_cases():
    for seed in SLIP_SEEDS:
        marks = [pytest.mark.xfail(reason=SLIP_MISS[seed], strict=False)] if seed in SLIP_MISS else []
        yield pytest.param(seed, marks=marks, id=str(seed))


@LONG
@pytest.mark.parametrize("seed", list(slip_cases()))
def test_top_cycle_slips(seed):
    run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase=f"CycleSlipsSeed{seed}")
