"""Build and run cocotb tests on Verilator."""

import fcntl
import hashlib
import os
import resource
import shutil
import time
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.check_results import get_results
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import Verilator, get_runner

from . import recorder

ROOT = Path(__file__).resolve().parents[2]

# A mutant run points these at its own copy of rtl/ and its own build folder.
RTL = Path(os.environ.get("ZM_RTL_ROOT", ROOT / "rtl")).resolve()
BUILD = Path(os.environ.get("ZM_SIM_BUILD", ROOT / "build" / "sim")).resolve()
BUILD_TAG = os.environ.get("ZM_BUILD_TAG", "")
# Every build and run, a mutant's too, adds its times to the one list of the
# checkout, so that CI can print the builds and cases with the most CPU.
TIMES = ROOT / "build" / "sim" / "times.txt"

BUILDS = {
    "main": {"P": 8, "NTAPS": 15, "NPHASES": 32},
    "small": {"P": 4, "NTAPS": 25, "NPHASES": 16},
    "mid": {"P": 16, "NTAPS": 7, "NPHASES": 64},
    "default": {"P": 64, "NTAPS": 15, "NPHASES": 32},
}

VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-O3",
    # Split the generated C++ so large builds compile in parallel and in
    # bounded memory.
    "--output-split-cfuncs",
    "1000",
    # Give VPI the nets of the top module only (and of its instances for the
    # unit benches that read one level down). The runner marks every net
    # public, which multiplies the generated C++ several times over and
    # keeps Verilator from optimizing the internal nets away.
    "--no-public-flat-rw",
]

# Line and branch coverage of every build, and the cover properties of the
# bound checkers, when ZM_COVERAGE=1 (make test in CI).
COVERAGE = os.environ.get("ZM_COVERAGE", "") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# C++ optimization of the generated model's per-clock code, which Verilator's
# make file compiles with -Os. Unit builds use -O1, because the phase search
# and the transforms unroll into very large functions on which -Os takes
# most of the build time. The P=8 top level uses -O2, because dozens of long
# runs share it. The other top levels use -O1, because each has one run in
# CI (P=4 and 16) or few thousand simulated clocks (P=64), so compile time
# and memory outweigh simulation speed.
CXX_OPT = {"OPT_FAST": "-O1", "OPT_GLOBAL": "-O1"}
CXX_OPT_TOP = {"OPT_FAST": "-O2", "OPT_GLOBAL": "-O2"}


def cxx_options(toplevel, parameters):
    """Make variables that set the C++ optimization of one build."""
    if toplevel == "zm_top" and parameters.get("P", 0) == 8:
        return dict(CXX_OPT_TOP)
    return dict(CXX_OPT)


# Compile through ccache where it is installed. Every build compiles the same
# Verilator run-time files (about 50 s of CPU), and a mutant build repeats
# most of its unit's files, so the cache in build/ccache serves them after
# the first build of each set of flags. It changes no object, so it is left
# out of the build folder name and stamp. The cache is held to 2 GB, which
# keeps every object of one CI run.
CCACHE = shutil.which("ccache")
if CCACHE:
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_MAXSIZE", "2G")


# Cap the C++ compile jobs of one build where many builds run side by side
# (ZM_BUILD_JOBS, set by CI), so that the pytest workers' builds together
# stay within the machine's memory. The top levels keep four, because their
# builds are the longest and most cases wait for them.
BUILD_JOBS_DEFAULT = cocotb_runner.MAX_PARALLEL_BUILD_JOBS


def build_jobs(toplevel):
    """C++ compile jobs of one build."""
    cap = os.environ.get("ZM_BUILD_JOBS")
    if not cap or toplevel == "zm_top":
        return BUILD_JOBS_DEFAULT
    return int(cap)


# The P=64 top level verilates the blocks in hier_blocks.vlt on their own, so
# that each is compiled once for all its instances. It also writes ten times
# the default statements per C++ file, because every file loads the 300 MB
# precompiled header of the model's root class, and with 500 files of 1 MB
# that load takes about a fifth of the compile time.
HIER_CONFIG = Path(__file__).with_name("hier_blocks.vlt")


def hier_args(toplevel, parameters):
    """Verilator arguments of the hierarchical blocks and file size of one build."""
    if toplevel == "zm_top" and parameters.get("P", 0) >= 64:
        return ["--hierarchical", str(HIER_CONFIG), "--output-split", "200000"]
    return []


class _Verilator(Verilator):
    """The cocotb Verilator runner, with make variables for the C++ compile."""

    make_vars = {}

    def _build_command(self):
        commands = super()._build_command()
        commands[-1] += [f"{name}={value}" for name, value in self.make_vars.items()]
        return commands


# Module depth whose nets the benches read: the nets of the top module,
# and one level down for the ingress, sync and tr benches (the tr bench
# reads the loop integrator against the word). Each level more
# gives VPI the nets of the blocks below and keeps Verilator from
# optimizing them, and at depth 2 the P=16 phase search alone is 465 MB of
# C++ (95 MB at depth 1).
PUBLIC_DEPTH = {"zm_ingress": 2, "zm_sync": 2, "zm_tr": 2}
PUBLIC_DEPTH_DEFAULT = 1


# cocotb's start-up in the simulator, with the reset hold between its setup
# and the first test.
START_HOOKS = (
    "cocotb_tools._coverage:start_cocotb_library_coverage",
    "cocotb.logging:_configure",
    "cocotb._init:init_package_from_simulation",
    "zmdv.sim:hold_reset",
    "cocotb.regression:_run_regression",
)


def hold_reset():
    """Drive clk and rst_n of the top module low before the simulator's first evaluation.

    Verilator gives each copy of a port inside the model its own random start
    value and copies the port in at the first evaluation, so a random clk can
    make a rising edge at time zero. The first write of a test lands only
    after that evaluation, so the values are set here instead.
    """
    import cocotb
    from cocotb.handle import Immediate

    held = []
    for name in ("clk", "rst_n"):
        try:
            handle = getattr(cocotb.top, name)
        except AttributeError:
            continue
        handle.set(Immediate(0))
        held.append(name)
    cocotb.log.info(f"held low before the first evaluation: {', '.join(held) or 'nothing'}")


# The zm_top builds with the recorder run inside a harness that puts the
# ADC player in front of the ADC ports.
PLAYER = ROOT / "dv" / "tests" / "top" / "zm_adc_player.sv"
HARNESS_CONFIG = ROOT / "dv" / "tests" / "top" / "zm_top_tb.vlt"

# Coverage counters go into the builds at the main build's P and the builds
# of modules without a P only. They double a unit's build time, and the
# builds of the other sizes elaborate the same lines with other widths.
COVERAGE_P = BUILDS["main"]["P"]


def recorder_files(toplevel, parameters):
    """Boundary recorder source, its layout and the harness source of a zm_top build, or None.

    ZM_NO_RECORDER=1 builds zm_top alone, and the bench then drives and
    reads the nets through VPI on every clock.
    """
    if toplevel != "zm_top" or os.environ.get("ZM_NO_RECORDER") == "1":
        return None
    from . import boundary

    p, ntaps, nphases = (parameters.get(k, d) for k, d in (("P", 64), ("NTAPS", 15), ("NPHASES", 32)))
    names = boundary.unit_signals(list(boundary.MODELS), p, ntaps, nphases)
    names += [n for _, payload in recorder.BENCH_GROUPS for n in payload]
    tag = "_".join(f"{k}{v}" for k, v in sorted(parameters.items()))
    return recorder.write(BUILD / "recorder", tag, RTL / "zm_top.v", names, boundary.QUALIFIER)


def _file_list(path):
    """Expand a -F file list into source paths and include folders."""
    sources, includes = [], []
    base = path.parent
    for line in path.read_text().split("\n"):
        line = line.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("+incdir+"):
            includes.append(base / line[len("+incdir+"):])
        elif line.startswith("-F "):
            more_sources, more_includes = _file_list(base / line[3:].strip())
            sources += more_sources
            includes += more_includes
        elif not line.startswith("-"):
            sources.append(base / line)
    return sources, includes


def _sva_list(filelist):
    """Checker list that goes with a file list: zm_sva.f, or sva.f beside a unit list."""
    path = RTL / filelist
    if path.name == "zm.f":
        return path.with_name("zm_sva.f")
    return path.with_name("sva.f")


def design_files(filelists=("zm.f",), sva=True):
    """Sources and include folders of the given lists under rtl/."""
    sources, includes = [], []
    for filelist in filelists:
        more_sources, more_includes = _file_list(RTL / filelist)
        sources += more_sources
        includes += more_includes
        if sva and _sva_list(filelist).exists():
            sva_sources, sva_includes = _file_list(_sva_list(filelist))
            sources += sva_sources
            includes += sva_includes
    unique = []
    for source in sources:
        if source.resolve() not in [u.resolve() for u in unique]:
            unique.append(source)
    return unique, includes


def _stamp(items):
    digest = hashlib.sha256()
    for item in items:
        if isinstance(item, Path) and item.is_file():
            digest.update(item.read_bytes())
        digest.update(str(item).encode())
    return digest.hexdigest()


def build_name(toplevel, parameters, filelists, extra_sources, args, sva):
    """Folder name of a build: top, parameters and a digest of the rest."""
    values = "_".join(f"{k}{v}" for k, v in sorted(parameters.items()))
    digest = hashlib.sha256(
        repr((list(filelists), [str(s) for s in extra_sources], args, sva)).encode()
    ).hexdigest()[:8]
    return f"{toplevel}_{values}_{digest}" if values else f"{toplevel}_{digest}"


def build(
    toplevel,
    parameters,
    name,
    filelists=("zm.f",),
    extra_sources=(),
    extra_args=(),
    sva=True,
    coverage=True,
):
    """Build a Verilator model once for a set of sources and parameters.

    Tests that ask for the same top, parameters, lists and arguments share one
    build folder, whatever name they give.
    """
    sources, includes = design_files(filelists, sva)
    sources += [Path(s) for s in extra_sources]
    record = recorder_files(toplevel, parameters)
    top = toplevel
    configs = []
    if record is not None:
        extra_sources = list(extra_sources) + [record[0], record[2], PLAYER]
        sources += [record[0], record[2], PLAYER]
        top = recorder.HARNESS
        # The configuration file gives VPI the nets of zm_top, one level
        # down. A public depth of 2 would open every unit as well.
        configs = [HARNESS_CONFIG]
    includes += sorted({s.parent for s in sources})
    args = VERILATOR_ARGS + ["--public-depth", str(PUBLIC_DEPTH.get(toplevel, PUBLIC_DEPTH_DEFAULT))]
    args += [str(config) for config in configs]
    hier = hier_args(toplevel, parameters)
    args += hier
    args += list(extra_args)
    if COVERAGE and coverage and parameters.get("P", COVERAGE_P) == COVERAGE_P:
        args += COVERAGE_ARGS
    make_vars = cxx_options(toplevel, parameters)
    build_dir = BUILD / (build_name(toplevel, parameters, filelists, extra_sources, args + sorted(make_vars.items()), sva)
                         + BUILD_TAG)
    build_dir.mkdir(parents=True, exist_ok=True)
    include_files = [f for d in includes for f in sorted(Path(d).glob("*.vh"))]
    stamp = _stamp(sources + configs + include_files + ([HIER_CONFIG] if hier else [])
                   + [toplevel, sorted(parameters.items()), args, sorted(make_vars.items())])
    with open(build_dir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = build_dir / ".stamp"
        if stamp_file.exists() and stamp_file.read_text() == stamp:
            return build_dir
        print(f"building {toplevel} {parameters} for {name} in {build_dir}", flush=True)
        started = time.time()
        children = resource.getrusage(resource.RUSAGE_CHILDREN)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = build_jobs(toplevel)
        runner = _Verilator()
        runner.make_vars = dict(make_vars, OBJCACHE=CCACHE) if CCACHE else make_vars
        try:
            runner.build(
                hdl_toplevel=top,
                sources=sources,
                includes=includes,
                parameters=parameters,
                build_args=args,
                build_dir=build_dir,
                log_file=build_dir / "build.log",
            )
        except BaseException:
            # tell a mutant run that the model did not build, which is no kill
            marker = os.environ.get("ZM_BUILD_FAIL_FILE")
            if marker:
                Path(marker).write_text(f"{build_dir}\n")
            raise
        finally:
            report_time(f"build of {build_dir.name}", started, children)
        drop_intermediates(build_dir)
        stamp_file.write_text(stamp)
    return build_dir


# Files of a finished Verilator build that only the C++ compile reads. A
# build of a unit leaves about ten times its simulator's size in them (the
# P=8 cpr build 560 MB for a 46 MB simulator), and ccache keeps the objects
# for a rebuild, so they are removed.
INTERMEDIATE_SUFFIXES = (".o", ".a", ".gch", ".cpp", ".h", ".d")


def drop_intermediates(build_dir):
    """Remove the C++ sources, objects and headers of a finished build, keeping the simulator."""
    removed = 0
    for folder, subfolders, files in os.walk(build_dir):
        subfolders[:] = [d for d in subfolders if not d.startswith("run_")]
        for file in files:
            if file.endswith(INTERMEDIATE_SUFFIXES):
                path = Path(folder) / file
                removed += path.stat().st_size
                path.unlink()
    print(f"build folder {build_dir.name}: {removed / 1e6:.0f} MB of intermediate files removed", flush=True)


def run(
    toplevel,
    test_module,
    parameters,
    name,
    filelists=("zm.f",),
    testcase=None,
    seed=1,
    extra_sources=(),
    extra_args=(),
    extra_env=None,
    sva=True,
    coverage=True,
):
    """Run one cocotb test module and fail unless every test in it passed."""
    build_dir = build(toplevel, parameters, name, filelists, extra_sources, extra_args, sva, coverage)
    runner = get_runner("verilator")
    tag = testcase if isinstance(testcase, str) else "all"
    test_dir = build_dir / f"run_{name}_{test_module}_{tag}_{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {
        "PYTHONPATH": os.pathsep.join(
            [str(ROOT / "dv"), str(ROOT / "dv" / "tests"), os.environ.get("PYTHONPATH", "")]
        ),
        "ZM_PARAMS": ",".join(f"{k}={v}" for k, v in parameters.items()),
    }
    # One BLAS thread: the bench's small matrix products gain nothing from
    # more, and idle BLAS threads spin on the CPU of a shared machine.
    for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS"):
        env[name] = os.environ.get(name, "1")
    env["PYGPI_USERS"] = ",".join(START_HOOKS)
    # Rewrite the assertions of the testbench only. cocotb rewrites every
    # module imported after its hook by default, SciPy and NumPy included,
    # and without a bytecode cache (PYTHONDONTWRITEBYTECODE) it does so again
    # in every run, which takes longer than many short tests.
    env["COCOTB_REWRITE_ASSERTION_FILES"] = os.environ.get(
        "COCOTB_REWRITE_ASSERTION_FILES", f"{ROOT / 'dv'}{os.sep}*.py")
    record = recorder_files(toplevel, parameters)
    top = toplevel
    if record is not None:
        env["ZM_RECORDER"] = str(record[1])
        top = recorder.HARNESS
    env.update(extra_env or {})
    started = time.time()
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=test_dir,
            plusargs=[
                "+verilator+rand+reset+2",
                f"+verilator+seed+{seed}",
                f"+verilator+coverage+file+{test_dir / 'coverage.dat'}",
            ],
            extra_env=env,
            log_file=test_dir / "sim.log",
        )
    except SystemExit as exit_error:
        # The runner exits on a failed test; name its failure so a caller
        # that counts failures (the acquisition target) can go on.
        message = failure_messages(test_dir, started)
        raise AssertionError(f"{test_module}: {message}, see {test_dir}/sim.log") from exit_error
    finally:
        report_time(f"{test_module} {tag} in {build_dir.name}", started, children)
    count, failed = get_results(results)
    assert count > 0, f"{test_module}: no test ran"
    assert failed == 0, f"{test_module}: {failed} of {count} failed, see {test_dir}/sim.log"


def report_time(what, started, children):
    """Print the wall time and the CPU time of the simulator since a start, and add them to build/sim/times.txt."""
    now = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = now.ru_utime + now.ru_stime - children.ru_utime - children.ru_stime
    wall = time.time() - started
    print(f"{what}: {wall:.0f} s wall, {cpu:.0f} s CPU", flush=True)
    # one short line per write, which parallel workers append whole
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    with open(TIMES, "a") as log:
        log.write(f"{what}\t{wall:.1f}\t{cpu:.1f}\n")


def failure_messages(test_dir, since):
    """The failure messages of the result files written in test_dir since a time, joined."""
    messages = []
    for path in sorted(Path(test_dir).glob("*.result.xml")):
        # a result file of an earlier run under another test name is not this run's
        if path.stat().st_mtime < since:
            continue
        for failure in ElementTree.parse(path).iter("failure"):
            messages.append(failure.get("message", "failed"))
    return "; ".join(messages) or "failed without a result"


def params_from_env():
    """Build parameters of the running simulation, as set by run()."""
    text = os.environ.get("ZM_PARAMS", "")
    return {k: int(v) for k, v in (item.split("=") for item in text.split(",") if item)}
