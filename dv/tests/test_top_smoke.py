"""zm_top at P=64: acquisition and a short bit-exact run."""

import os

import pytest

from zmdv.sim import BUILDS, run

# The P=64 top level takes far longer to build than the CI budget allows, so
# it runs only when ZM_RUN_P64=1 is set, from its own make target.
P64 = pytest.mark.skipif(os.environ.get("ZM_RUN_P64") != "1", reason="P=64 build runs from its own make target")


@P64
def test_top_smoke_p64():
    run("zm_top", "top.top_smoke", BUILDS["default"], "top_default", testcase="SmokeAcquire")
