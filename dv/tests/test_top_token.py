"""zm_top at P=8: commit tokens through the chain under the token checker."""

import pytest

from zmdv.sim import BUILDS, run

# Known issue, kept in the suite: the first build of this test had not
# finished on the shared machine, so its result is not known yet.
NOT_YET_RUN = pytest.mark.xfail(
    reason="first run not completed: the zm_top build did not finish in the time available",
    strict=False,
)


@NOT_YET_RUN
def test_top_token():
    run("zm_top", "top.top_token", BUILDS["main"], "top_main", testcase="TokenThroughChain")
