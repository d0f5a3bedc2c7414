"""Test order for parallel runs."""

# Cases that took longest in a full run, with the builds that they wait for.
# Starting them first keeps them from forming the tail of a parallel run.
# make test hands out one case at a time (--maxschedchunk 1) after a first
# pair per worker, so neighbours here are from different builds and start
# on different workers.
FIRST = (
    "test_cpr.py::test_cpr_range[slips_corrected-mid]",
    "test_top_smoke.py::test_top_smoke[small]",
    "test_cpr.py::test_cpr_range[steady_tracking-mid]",
    "test_top_smoke.py::test_top_smoke[mid]",
    "test_cpr.py::test_cpr_main[slips_without_correction]",
    "test_top_acquire.py::",
    "test_adapt_bringup.py::",
    "test_top_traffic.py::",
    "test_mimo_unit.py::",
    "test_top_reconfig.py::",
    "test_adapt_unit.py::",
    "test_top_directed.py::",
    "test_ingress_unit.py::test_ingress_deskew_and_reset[64]",
    "test_top_blind.py::",
)


def _rank(item):
    for index, prefix in enumerate(FIRST):
        if prefix in item.nodeid:
            return index
    return len(FIRST)


def pytest_collection_modifyitems(session, config, items):
    # move the long cases to the front, keeping the order within each rank
    items[:] = sorted(items, key=_rank)
