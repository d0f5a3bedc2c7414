"""zm_top at P=8: commit tokens through the chain under the token checker."""

from zmdv.sim import BUILDS, run


def test_top_token():
    run("zm_top", "top.top_token", BUILDS["main"], "top_main", testcase="TokenThroughChain")
