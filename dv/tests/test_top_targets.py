"""zm_top at P=8: the stated accuracy, acquisition and cycle-slip targets."""

import pytest

from zmdv.sim import BUILDS, run

ACQUISITION_SEEDS = [8200 + k for k in range(20)]
# These targets need blind acquisition and tracking, so they are not run
# until the adaptation algorithms exist.
NO_ADAPTATION = pytest.mark.xfail(
    reason="zm_adapt has no adaptation algorithm yet, so ad_converged stays low while it owns the taps",
    run=False,
    strict=False,
)


@NO_ADAPTATION
def test_top_accuracy():
    run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase="AccuracyTarget")


@NO_ADAPTATION
def test_top_acquisition_19_of_20():
    missed = []
    for seed in ACQUISITION_SEEDS:
        try:
            run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase=f"AcquireSeed{seed}")
        except AssertionError as error:
            missed.append(seed)
            print(f"seed {seed}: no lock within four superframes ({error})")
            if len(missed) > 1:
                break
    print(f"missed {missed} of the {len(ACQUISITION_SEEDS)} seeded channels")
    assert len(missed) <= 1


@NO_ADAPTATION
def test_top_cycle_slips():
    run("zm_top", "top.top_targets", BUILDS["main"], "top_main", testcase="CycleSlips")
