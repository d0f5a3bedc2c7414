"""Test order for parallel runs."""

# A worker that needs a build another worker is compiling waits on its lock,
# so the first case of each long build goes out first, longest build first.
BUILDS = (
    "test_top_smoke.py::test_top_smoke[mid]",
    "test_top_acquire.py::test_top_acquire[AcquireQpsk1101]",
    "test_top_smoke.py::test_top_smoke[small]",
    "test_cpr.py::test_cpr_range[slips_corrected-mid]",
    "test_cpr.py::test_cpr_main[slips_without_correction]",
    "test_adapt_bringup.py::",
    "test_mimo_unit.py::",
    "test_ingress_unit.py::test_ingress_deskew_and_reset[64]",
)

# Cases that need no simulator build keep the other workers busy meanwhile.
NO_BUILD = (
    "test_channel.py::",
    "test_model_adapt.py::",
    "test_model_boundary.py::",
    "test_model_cdeq.py::",
    "test_model_chain.py::",
    "test_model_common.py::",
    "test_model_cpr.py::",
    "test_model_demap.py::",
    "test_model_foe.py::",
    "test_model_ingress.py::",
    "test_model_mimo.py::",
    "test_model_mon.py::",
    "test_model_sync.py::",
    "test_model_tr.py::",
    "test_regs_header.py::",
)

# Then the cases that took longest, so that none of them forms the tail of
# the run: the top-level cases that replay every unit or zm_adapt, then the
# other top-level cases, then the long unit cases.
LONG = (
    "test_top_traffic.py::test_top_traffic[GapsInTrainingPilotCommit]",
    "test_top_traffic.py::test_top_traffic[ResetMidTraffic]",
    "test_top_blind.py::test_top_blind[SingularRecovered]",
    "test_top_blind.py::test_top_blind[YOutputLate]",
    "test_top_blind.py::test_top_blind[Blind16qam]",
    "test_top_blind.py::test_top_blind[BlindQpsk]",
    "test_top_blind.py::test_top_blind[Sop",
    "test_top_mon.py::test_top_mon[TrainingBer]",
    "test_top_directed.py::test_top_directed[QuarterTurnSlips]",
    "test_top_directed.py::test_top_directed[InterpolatorSlipOnBlockBoundary]",
    "test_top_",
    "test_foe_unit.py::test_foe_aid[default]",
    "test_adapt_trajectory.py::",
    "test_cpr.py::test_cpr_range[steady_tracking-mid]",
    "test_adapt_unit.py::",
)

FIRST = BUILDS + NO_BUILD + LONG


def _rank(item):
    for index, prefix in enumerate(FIRST):
        if prefix in item.nodeid:
            return index
    return len(FIRST)


def pytest_collection_modifyitems(session, config, items):
    # move the long cases to the front, keeping the order within each rank
    items[:] = sorted(items, key=_rank)
