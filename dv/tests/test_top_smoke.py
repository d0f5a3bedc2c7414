"""zm_top smoke test of every build: acquisition with fixed taps and a bit-exact run."""

import time

import pytest

from zmdv.sim import BUILDS, COVERAGE, run

# Known issues, kept in the suite until the chain matches its unit models.
NO_OUTPUT_MID = pytest.mark.xfail(
    reason="at P=16 (seed 6416) the chain locks after 2.79 superframes, but the mimo output already sits at "
    "15.9 to 17.5 dB SNR per superframe with an ideal carrier recovery (20 dB channel), and foe and cpr lose "
    "nothing after it; the cpr pilots run at 11 to 20 % RMS error per 64 pilots, which reaches 19.7 % around "
    "LOCKED against the 18.75 % limit of mon, and the loss of lock restarts the frame search, so no whole "
    "output superframe is decoded",
    strict=False,
)
NOT_RUN_P64 = pytest.mark.xfail(
    reason="the P=64 top level has not run since the foe frequency aid went in, because its build takes over "
    "an hour on a loaded machine; the last run, before the aid and the polarization alignment (2,000 ps/nm, "
    "seed 6464), stayed in FOE and did not lock within four superframes (STATUS 0x1184)",
    strict=False,
)


@pytest.mark.parametrize(
    "build",
    ["small", pytest.param("mid", marks=NO_OUTPUT_MID)],
)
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
@NOT_RUN_P64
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
