"""Phase recovery unit testbench."""

import pytest

from zmdv.sim import BUILDS, run

FILES = ("common/common.f", "cpr/cpr.f")
TESTS = [
    "steady_tracking",
    "latency_back_to_back",
    "slips_corrected",
    "slips_without_correction",
    "commit_count_and_format",
    "reset_in_traffic",
    "bitexact_model",
    "slips_model",
    "states_and_clear_model",
    "lock_after_steady_references",
    "corrupted_training_model",
    "corrupted_trainings_keep_data",
]


def parameters(build):
    return {"P": BUILDS[build]["P"], "NPHASES": BUILDS[build]["NPHASES"]}


@pytest.mark.parametrize("testcase", TESTS)
def test_cpr_main(testcase):
    run("zm_cpr", "cpr.cpr_tb", parameters("main"), "cpr_main", filelists=FILES, testcase=testcase)


@pytest.mark.parametrize("build", ["small", "mid"])
@pytest.mark.parametrize(
    "testcase",
    ["steady_tracking", "latency_back_to_back", "slips_corrected", "bitexact_model", "corrupted_training_model",
     "corrupted_trainings_keep_data"],
)
def test_cpr_range(build, testcase):
    # Leave the P=16 model without coverage counters, whose phase search then
    # takes the C++ compiler about 40 minutes longer. The same lines are
    # counted in the P=4 and P=8 models.
    run("zm_cpr", "cpr.cpr_tb", parameters(build), f"cpr_{build}", filelists=FILES,
        testcase=testcase, coverage=build != "mid")
