"""zm_top smoke test of every build: acquisition with fixed taps and a bit-exact run."""

import pytest

from zmdv.sim import BUILDS, run

# Known issues, kept in the suite until the chain matches its unit models.
CHAIN_MISMATCH_SMALL = pytest.mark.xfail(
    reason="the chain does not yet match its unit models at P=4: it locks and decodes two superframes "
    "without bit errors, but two boundaries differ from their models (seed 6404): adapt at clock 1 "
    "(converged event 0: expected 1, seen 0) and foe at clock 16529 (stream event 16443 lane 1 field xi)",
    strict=False,
)
NO_OUTPUT_MID = pytest.mark.xfail(
    reason="at P=16 the chain locks after 1.78 superframes (seed 6416), but no whole output superframe "
    "reaches the LLR port in the 3.2 superframes after lock; the boundary checks, which now run first, "
    "have not been run on this build",
    strict=False,
)
NOT_RUN_P64 = pytest.mark.xfail(
    reason="the P=64 top level has not yet run to the end; the chain does not match its unit models at "
    "P=4 (adapt and foe) and P=8 (cpr and foe)",
    strict=False,
)


@pytest.mark.parametrize(
    "build",
    [pytest.param("small", marks=CHAIN_MISMATCH_SMALL), pytest.param("mid", marks=NO_OUTPUT_MID)],
)
def test_top_smoke(build):
    run("zm_top", "top.top_smoke", BUILDS[build], f"top_{build}", testcase="SmokeAcquire")


@pytest.mark.p64
@NOT_RUN_P64
def test_top_smoke_p64():
    run("zm_top", "top.top_smoke", BUILDS["default"], "top_default", testcase="SmokeAcquire")


# The architecture's simulation budget for the P=8 top level under cocotb,
# which applies to the whole bench and is checked against process time, so
# that other jobs on the machine do not count. The other two cases show where
# the time goes.
SPEED_TARGET = 2000


@pytest.mark.speed
@pytest.mark.parametrize("testcase", ["SpeedFull", "SpeedNoProbe", "SpeedSimulator"])
def test_top_speed(testcase, tmp_path):
    path = tmp_path / "speed.txt"
    run("zm_top", "top.top_smoke", BUILDS["main"], "top_main", testcase=testcase, extra_env={"ZM_SPEED_FILE": str(path)})
    name, wall, cpu = path.read_text().split()
    print(f"\n{name}: {float(cpu):.0f} beats per process second, {float(wall):.0f} per wall second at P=8 "
          f"(budget {SPEED_TARGET} for the whole bench)")
    if name == "SpeedFull":
        assert float(cpu) >= SPEED_TARGET, f"{float(cpu):.0f} beats per process second, below {SPEED_TARGET}"
