"""zm_cdeq unit tests at every build size."""

import pytest

from zmdv.sim import run

CDEQ = ("common/common.f", "cdeq/cdeq.f")
SIZES = [4, 8, 16]
CASES = ["identity", "overlap_save", "bank_switch", "window", "reset_in_traffic"]

# P=64 runs a smoke subset from make test-p64, and its 256-point transforms
# are covered through the whole unit.
SMOKE_64 = ["overlap_save", "bank_switch"]


@pytest.mark.parametrize("p", SIZES)
@pytest.mark.parametrize("kind", ["forward", "inverse"])
def test_cdeq_transform(p, kind):
    points = 4 * p
    toplevel = "zm_cdeq_fft" if kind == "forward" else "zm_cdeq_ifft"
    run(
        toplevel,
        "cdeq.zm_cdeq_fft_tb",
        {"N": points, "L": points.bit_length() - 1, "DW": 16},
        f"cdeq_{kind}_{points}",
        filelists=CDEQ,
        extra_env={"CDEQ_TRANSFORM": kind},
    )


@pytest.mark.parametrize(
    "p, testcase",
    [(p, case) for p in SIZES for case in CASES]
    + [pytest.param(64, case, marks=pytest.mark.p64) for case in SMOKE_64],
)
def test_cdeq(p, testcase):
    run(
        "zm_cdeq",
        "cdeq.zm_cdeq_tb",
        {"P": p},
        f"cdeq_p{p}",
        filelists=CDEQ,
        testcase=testcase,
    )
