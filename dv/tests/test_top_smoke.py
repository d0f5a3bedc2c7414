"""zm_top smoke test of every build: acquisition with fixed taps and a bit-exact run."""

import time

import pytest

from zmdv.sim import BUILDS, COVERAGE, run

# Each of these builds serves this one case, and the two take about 1,000 s
# of CPU with the run, so they run from make test-sizes, outside CI.
@pytest.mark.sizes
@pytest.mark.parametrize("build", ["small", "mid"])
def test_top_smoke(build):
    start = time.time()
    try:
        run("zm_top", "top.top_smoke", BUILDS[build], f"top_{build}", testcase="SmokeAcquire")
    finally:
        print(f"SmokeAcquire at {build}: wall time {time.time() - start:.0f} s")


def test_top_recorder():
    """The boundary recorder gives the bench exactly what VPI reads on every clock."""
    run("zm_top", "top.top_smoke", BUILDS["main"], "top_main", testcase="RecorderAgreesWithVpi")


@pytest.mark.p64top
def test_top_smoke_p64():
    run("zm_top", "top.top_smoke", BUILDS["default"], "top_default", testcase="SmokeAcquire")


# The architecture's simulation budget for the P=8 top level under cocotb,
# which applies to the whole bench and is checked against process time, so
# that other jobs on the machine do not count. The other two cases show where
# the time goes.
SPEED_TARGET = 2000

SLOWED_BY_COVERAGE = pytest.mark.xfail(
    COVERAGE,
    reason="with ZM_COVERAGE=1 (CI) the coverage counters slow the simulator, and the whole bench measured "
    "1,707 beats per process second beside seven other workers; make speed measures the bench without them",
    strict=False,
)


@pytest.mark.speed
@pytest.mark.parametrize(
    "testcase",
    [pytest.param("SpeedFull", marks=SLOWED_BY_COVERAGE), "SpeedNoProbe", "SpeedSimulator"],
)
def test_top_speed(testcase, tmp_path):
    path = tmp_path / "speed.txt"
    run("zm_top", "top.top_smoke", BUILDS["main"], "top_main", testcase=testcase, extra_env={"ZM_SPEED_FILE": str(path)})
    name, wall, cpu = path.read_text().split()
    print(f"\n{name}: {float(cpu):.0f} beats per process second, {float(wall):.0f} per wall second at P=8 "
          f"(budget {SPEED_TARGET} for the whole bench)")
    if name == "SpeedFull":
        assert float(cpu) >= SPEED_TARGET, f"{float(cpu):.0f} beats per process second, below {SPEED_TARGET}"
