#!/usr/bin/env python3
"""Top-level test of the small build with unit netlists in place of their RTL."""

import argparse
import gzip
import hashlib
import json
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import cocotb_tools.runner as runner  # noqa: E402
from xcheck import FLOW_HOME, UNITS  # noqa: E402
from zmdv.sim import BUILDS, CCACHE, CXX_OPT, RTL, run  # noqa: E402
from zmdv.sim import VERILATOR_ARGS as SIM_ARGS  # noqa: E402

LIBERTY = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"
CELL_LIBS = ["AO_RVT_TT_nldm_211120.lib.gz", "INVBUF_RVT_TT_nldm_220122.lib.gz", "OA_RVT_TT_nldm_211120.lib.gz",
             "SIMPLE_RVT_TT_nldm_211120.lib.gz", "SEQ_RVT_TT_nldm_220123.lib"]
BUILD = BUILDS["small"]

SMOKE_CASE = "top.top_smoke:SmokeAcquire"

# The netlist leaves some cell outputs open.
VERILATOR_ARGS = ["-Wno-PINMISSING", "-Wno-UNOPTFLAT", "--timescale-override", "1ns/1ps"]


def liberty_files(folder):
    """The typical-corner liberty files of the cells, unpacked into a folder."""
    folder.mkdir(parents=True, exist_ok=True)
    files = []
    for name in CELL_LIBS:
        source = LIBERTY / f"asap7sc7p5t_{name}"
        target = folder / source.name.removesuffix(".gz")
        if not target.exists():
            data = source.read_bytes()
            Path(f"{target}.tmp").write_bytes(gzip.decompress(data) if source.suffix == ".gz" else data)
            Path(f"{target}.tmp").rename(target)
        files.append(target)
    return files


def expand_cells(netlist, unit, folder, top=None):
    """The netlist with each cell replaced by its liberty function.

    The flow's own cell models build their flops from UDPs, which Verilator
    updates in the active region, so a flop can pass a new value to the next
    one in the same edge. The liberty functions give flops with nonblocking
    writes. Expanding them here rather than in Verilator keeps its build
    small, because Verilator spends far more memory on a cell instance than
    on the gates inside it. The netlist's own modules are kept.
    """
    top = top or unit
    digest = hashlib.sha256(netlist.read_bytes()).hexdigest()[:8]
    target = folder / f"{top}_cells_{digest}.v"
    if target.exists():
        return target
    commands = [f"read_liberty -ignore_miss_func {path}" for path in liberty_files(ROOT / "build" / "gates" / "cells")]
    commands += [
        f"read_verilog {netlist}",
        f"hierarchy -top {top}",
        "setattr -mod -set keep_hierarchy 1 *",
        "setattr -mod -unset keep_hierarchy *_ASAP7_75t_R",
        "flatten -noscopeinfo",
        # Fold the tie cells into the set and reset pins, share the reset
        # inverters that this leaves, and drop the unused inverted flop of
        # each flop cell, which would otherwise double the flops
        "opt_expr",
        "opt_merge",
        "opt_dff -nodffe -nosdff",
        "opt_clean -purge",
        f"write_verilog -noattr {target}.tmp",
    ]
    subprocess.run(["yosys", "-q", "-l", str(folder / f"{top}_cells.log"), "-p", "; ".join(commands)], check=True)
    Path(f"{target}.tmp").rename(target)
    return target


def unit_folder(unit):
    """Folder of a unit under rtl/, its name without the zm_ prefix."""
    return unit.removeprefix("zm_")


def rtl_parameters(unit):
    """Names of the parameters that the unit's RTL declares."""
    text = (RTL / unit_folder(unit) / f"{unit}.v").read_text()
    header = text[:text.index(");")]
    return re.findall(r"parameter\s+(?:integer\s+)?(\w+)\s*=", header)


def gate_module(netlist, unit, folder):
    """The unit's netlist under zm_gl_ names, and a wrapper with the RTL unit's name and parameters around it."""
    text = netlist.read_text()
    modules = re.findall(r"^module (\w+)\s*\(", text, re.M)
    if unit not in modules:
        raise ValueError(f"no module {unit} in {netlist}")

    # Rename every module of the netlist, which would clash with the RTL modules of the same name
    for name in modules:
        text = re.sub(rf"^module {name}\s*\(", f"module zm_gl_{name}(", text, flags=re.M)
        text = re.sub(rf"^(\s+){name}(\s+\S+\s*\()", rf"\1zm_gl_{name}\2", text, flags=re.M)

    # Copy the ports of the netlist's top
    start = text.index(f"module zm_gl_{unit}(")
    body = text[start:text.index("endmodule", start)]
    ports = re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\S+);", body, re.M)
    if not ports:
        raise ValueError(f"no ports of {unit} in {netlist}")

    # Take the parameters of the RTL instance and refuse any other build
    names = rtl_parameters(unit)
    values = {name: BUILD[name] for name in names if name in BUILD}
    header = [f"parameter {name} = {values.get(name, 0)}" for name in names]
    lines = [f"module {unit}" + (f" #({', '.join(header)})" if header else "") + " ("]
    lines.append(",\n".join(f"  {direction} {width}{name}" for direction, width, name in ports))
    lines.append(");")
    if values:
        checks = " || ".join(f"{name} != {value}" for name, value in values.items())
        lines.append(f"  initial if ({checks}) $fatal(1, \"{unit}: netlist of the small build only\");")
    lines.append(f"  zm_gl_{unit} u_gates (")
    lines.append(",\n".join(f"    .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    lines.append("endmodule")
    wrapper = folder / f"{unit}_wrapper.v"
    wrapper.write_text("\n".join(lines) + "\n")
    renamed = folder / f"{unit}_gates.v"
    renamed.write_text(text)
    return wrapper, renamed


def file_lists(units, sources, folder):
    """zm.f and zm_sva.f of the top level with the RTL and checkers of some units replaced by other sources."""
    replaced = {unit_folder(unit) for unit in units}
    for name in ("zm.f", "zm_sva.f"):
        lines = []
        for line in (RTL / name).read_text().split("\n"):
            line = line.strip()
            if not line:
                continue
            if line.startswith("-F "):
                listed = (RTL / line[3:].strip()).resolve()
                if listed.parent.name not in replaced:
                    lines.append(f"-F {listed}")
            elif line.startswith("+incdir+"):
                lines.append(f"+incdir+{(RTL / line[len('+incdir+'):]).resolve()}")
            else:
                lines.append(str((RTL / line).resolve()))
        if name == "zm.f":
            lines += [str(path) for path in sources]
        (folder / name).write_text("\n".join(lines) + "\n")
    return folder / "zm.f"


def module_texts(text):
    """The text of each module of a netlist by name."""
    modules = {}
    for chunk in text.split("endmodule\n"):
        match = re.search(r"^module (\w+)\s*\(", chunk, re.M)
        if match:
            modules[match.group(1)] = chunk[match.start():] + "endmodule\n"
    return modules


# An instance of a netlist module, its name escaped where it holds a generate scope
INSTANCE = re.compile(r"^\s+(\w+)\s+(\\\S+|\w+)\s*\(", re.M)
CELL = re.compile(r"^\s+\w+_ASAP7_75t_R\s", re.M)

# Largest module of a piece that is expanded and verilated whole
SPLIT_CELLS = 200_000


def rtl_instances(unit, folder):
    """Module and parameter values of every RTL instance below the unit by path, from Verilator's elaborated tree."""
    target = folder / f"{unit}_tree.json"
    command = ["verilator", "--json-only", "--json-only-output", str(target), "-Mdir", str(folder / "tree"),
               "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", unit, "-F", str(RTL / "zm.f")]
    command += [f"-G{name}={BUILD[name]}" for name in rtl_parameters(unit) if name in BUILD]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    modules = {module["name"]: module for module in json.loads(target.read_text())["modulesp"]}

    def cells(node, scope, found):
        if isinstance(node, list):
            for item in node:
                cells(item, scope, found)
        elif isinstance(node, dict):
            if node.get("type") == "CELL":
                found.append((scope + [node["name"]], node["modName"]))
                return found
            if node.get("type") in ("BEGIN", "GENBLOCK", "GENFOR", "GENIF") and node.get("name"):
                scope = scope + [node["name"]]
            for key, value in node.items():
                if key != "type":
                    cells(value, scope, found)
        return found

    def parameters(name):
        values = {}
        for item in modules[name]["stmtsp"]:
            if item.get("varType") == "GPARAM" and item.get("valuep") and item["valuep"][0]["type"] == "CONST":
                values[item["name"]] = item["valuep"][0]["name"]
        return values

    # Walk down from the unit, each module's cells listed once
    listed, found, pending = {}, {}, [([], unit)]
    while pending:
        path, name = pending.pop()
        if name not in listed:
            listed[name] = cells(modules[name]["stmtsp"], [], [])
        for scope, child in listed[name]:
            found[".".join(path + scope)] = (modules[child]["origName"], parameters(child))
            pending.append((path + scope, child))
    return found


def port_lines(body):
    """Header and port declarations of a netlist module."""
    header = body[:body.index(";") + 1]
    return header, re.findall(r"^\s*(?:input|output|inout)\b[^;]*;", body, re.M)


def split_module(name, body, folder):
    """A large netlist module cut into one submodule per output port; each new module's text by name.

    Each submodule takes the cells in the input cone of its port that the
    earlier ones left, and Yosys adds ports for the nets that cross.
    """
    digest = hashlib.sha256(body.encode()).hexdigest()[:8]
    source, target = folder / f"{name}_whole.v", folder / f"{name}_split_{digest}.v"
    if not target.exists():
        source.write_text(body)
        outputs = re.findall(r"^\s*output\s+(?:\[\d+:\d+\]\s+)?(\w+);", body, re.M)
        commands = [f"read_liberty -lib {path}" for path in liberty_files(ROOT / "build" / "gates" / "cells")]
        commands += [f"read_verilog {source}", f"hierarchy -top {name}", f"cd {name}"]
        commands += [f"submod -name {name}_{port} o:{port} %ci* t:{name}_* %d" for port in outputs]
        commands += ["cd ..", f"write_verilog -noattr {target}.tmp"]
        subprocess.run(["yosys", "-q", "-l", str(folder / f"{name}_split.log"), "-p", "; ".join(commands)], check=True)
        Path(f"{target}.tmp").rename(target)
    return module_texts(target.read_text())


def piece_sources(unit, netlist, names, folder):
    """The unit's netlist with only its top and the named modules in gates; its file, the shims and the cell count.

    Every module below a named one is in gates as well. Any other child
    becomes a shim with the netlist module's name and ports around the RTL
    module, with the parameters of the RTL instance at the same path. Each
    module is expanded on its own with its children as black boxes, so Yosys
    holds one module at a time, and a module above SPLIT_CELLS is first cut
    into submodules. The modules below the top that get libraries of their
    own are returned as well.
    """
    modules = module_texts(netlist.read_text())
    children = {name: [(kind, instance.lstrip("\\")) for kind, instance in INSTANCE.findall(body) if kind in modules]
                for name, body in modules.items()}
    known = {re.sub(r"_\d+$", "", name) for name in modules}
    if set(names) - known:
        raise ValueError(f"no module {' '.join(sorted(set(names) - known))} in {netlist}")

    # Take the named modules and all below them
    gates, pending = {unit}, [name for name in modules if re.sub(r"_\d+$", "", name) in names]
    while pending:
        name = pending.pop()
        if name not in gates:
            gates.add(name)
            pending += [kind for kind, _ in children[name]]

    # Cut the largest modules
    own = {kind for kind, _ in children[unit] if kind in gates}
    for name in sorted(gates):
        if len(CELL.findall(modules[name])) > SPLIT_CELLS:
            parts = split_module(name, modules[name], folder)
            print(f"gates-top: {name} cut into {' '.join(sorted(set(parts) - {name}))}", flush=True)
            for part, body in parts.items():
                modules[part] = body
                children[part] = [(kind, instance.lstrip("\\")) for kind, instance in INSTANCE.findall(body)
                                  if kind in parts]
            own |= set(parts)
            gates |= set(parts)

    # Find the RTL of every other child, the same at each of its paths, and count the cells in gates
    rtl = rtl_instances(unit, folder)
    shims, cells, pending = {}, 0, [("", unit)]
    while pending:
        path, name = pending.pop()
        cells += len(CELL.findall(modules[name]))
        for kind, instance in children[name]:
            if kind in gates:
                pending.append((f"{path}{instance}.", kind))
            elif shims.setdefault(kind, rtl[path + instance]) != rtl[path + instance]:
                raise ValueError(f"{kind} stands for RTL instances with different parameters")

    # Expand each module in gates with black boxes for its children
    parts = []
    for name in sorted(gates):
        stubs = []
        for kind in sorted({kind for kind, _ in children[name]}):
            header, ports = port_lines(modules[kind])
            stubs.append("(* blackbox *)\n" + "\n".join([header] + ports + ["endmodule\n"]))
        source = folder / f"{name}_module.v"
        source.write_text(modules[name] + "".join(stubs))
        parts.append(expand_cells(source, unit, folder, top=name).read_text())

    # Wrap the RTL of the rest
    for name, (module, values) in sorted(shims.items()):
        header, ports = port_lines(modules[name])
        lines = [header] + ports
        overrides = ", ".join(f".{key}({value})" for key, value in values.items())
        lines.append(f"  {module} " + (f"#({overrides}) " if overrides else "") + "u_rtl (")
        lines.append(",\n".join(f"    .{port}({port})" for port in (line.rstrip(";").split()[-1] for line in ports)))
        lines.append("  );\nendmodule\n")
        parts.append("\n".join(lines))
    target = folder / f"{unit}_piece.v"
    target.write_text("".join(parts))
    return target, set(shims), own, cells


def split_modules(text):
    """Each module of a netlist by name, with the names of the netlist modules that it instantiates."""
    return {name: (body, re.findall(r"^\s+(zm_gl_\w+)\s+\S+\s*\(", body, re.M))
            for name, body in module_texts(text).items()}


def compile_library(name, sources, folder, jobs, filelists=()):
    """Verilate and compile one module with its sources into a library; its wrapper module and archive.

    The folder is named after the digest of the sources and of the RTL in
    the file lists, so a changed netlist gives a new library and a new
    top-level build.
    """
    listed = sorted(path for filelist in filelists for path in filelist.parent.glob("*.v"))
    digest = hashlib.sha256(b"".join(path.read_bytes() for path in sources + listed)).hexdigest()[:8]
    target = folder / f"lib_{name}_{digest}"
    wrapper, archive = target / f"{name}.sv", target / f"lib{name}.a"
    if wrapper.exists() and archive.exists():
        return wrapper, archive
    command = ["verilator", "--cc", "--lib-create", name, "--top-module", name, "-Mdir", str(target)]
    command += SIM_ARGS + VERILATOR_ARGS + [arg for path in filelists for arg in ("-F", str(path))]
    command += [str(path) for path in sources]

    # Compile after Verilator has ended, because with --build it keeps its
    # memory through the compile
    compile_command = ["make", "-j", str(jobs), "-C", str(target), "-f", f"V{name}.mk"]
    compile_command += [f"{key}={value}" for key, value in CXX_OPT.items()]
    if CCACHE:
        compile_command.append(f"OBJCACHE={CCACHE}")
    print(f"gates-top: verilating {name} on its own in {target}", flush=True)
    started = time.time()
    log = folder / f"{name}.log"
    with open(log, "w") as output:
        for step in (command, compile_command):
            if subprocess.run(step, stdout=output, stderr=subprocess.STDOUT).returncode != 0:
                raise RuntimeError(f"{name} did not build, see {log}")
    if not archive.exists():
        raise RuntimeError(f"{name} did not build, see {log}")
    print(f"gates-top: {name} built in {time.time() - started:.0f} s", flush=True)
    return wrapper, archive


def library(unit, netlist, folder, jobs, shims=(), own=()):
    """Libraries of a unit's netlist; the wrapper module of its top and every archive in link order.

    The top-level build links the libraries and never holds the netlist, so
    the Verilator runs do not add up. A netlist module with more than one
    instance gets a library of its own, built once and linked by the
    modules above it, as Verilator's hierarchical blocks are. Verilator's
    own hierarchical mode is not used, because its first run holds the
    whole netlist while it waits for the blocks.

    For a piece of the unit, the modules in own get libraries of their own
    as well, to bound each Verilator run, and a library that holds a shim
    reads the unit's RTL.
    """
    modules = split_modules(netlist.read_text())
    shims = {f"zm_gl_{name}" for name in shims}
    counts = {}
    for _, children in modules.values():
        for child in children:
            counts[child] = counts.get(child, 0) + 1
    repeated = {name for name, count in counts.items() if count > 1 and name in modules}
    repeated |= {f"zm_gl_{name}" for name in own}
    if repeated:
        print(f"gates-top: {' '.join(sorted(repeated))} built as libraries of their own", flush=True)

    # Build the repeated modules bottom up, then the top
    built = {}
    order = []

    def build(name):
        if name in built:
            return built[name][0]
        kept, wrappers, pending = [], [], [name]
        while pending:
            module = pending.pop()
            if module in kept:
                continue
            kept.append(module)
            for child in modules[module][1]:
                if child in repeated and child != name:
                    wrapper = build(child)
                    if wrapper not in wrappers:
                        wrappers.append(wrapper)
                elif child in modules:
                    pending.append(child)
        source = folder / f"{name}_part.v"
        source.write_text("".join(modules[module][0] for module in kept))

        # Add the simulation models of the RAM macros that the modules use
        macros = sorted(set(re.findall(r"^\s+(fakeram7_\w+)\s", source.read_text(), re.M)))
        models = [RTL / "common" / "macros" / f"{macro}.v" for macro in macros]
        filelists = []
        if shims & set(kept):
            filelists = [RTL / "common" / "common.f", RTL / unit_folder(unit) / f"{unit_folder(unit)}.f"]
        built[name] = compile_library(name, wrappers + models + [source], folder, jobs, filelists)
        order.append(name)
        return built[name][0]

    top = build(f"zm_gl_{unit}")
    archives = [built[name][1] for name in reversed(order)]
    return top, archives


def check(units, netlists, jobs, names=None, case=SMOKE_CASE):
    """Build the top level with the units' netlists, or with a piece of one unit's netlist, and run one case."""
    module, testcase = case.split(":")
    label = "_".join(unit[3:] for unit in units)
    if names is not None:
        label += "_" + ("_".join(name.removeprefix(units[0] + "_") for name in names) or "top")
    folder = ROOT / "build" / "gates" / "top" / label
    folder.mkdir(parents=True, exist_ok=True)
    sources, extra_args = [], list(VERILATOR_ARGS)
    for unit in units:
        netlist = netlists / unit / "netlist.v"
        if not netlist.exists():
            print(f"gates-top: {unit} has no netlist at {netlist}", flush=True)
            return False
        shims, own = set(), set()
        if names is None:
            expanded = expand_cells(netlist, unit, folder)
        else:
            expanded, shims, own, cells = piece_sources(unit, netlist, names, folder)
            print(f"gates-top: {unit} top and {' '.join(names) or 'no submodule'} in gates, {cells} cells, "
                  f"RTL for {' '.join(sorted(shims))}", flush=True)
        wrapper, renamed = gate_module(expanded, unit, folder)
        try:
            library_wrapper, archives = library(unit, renamed, folder, jobs, shims, own)
        except RuntimeError as error:
            print(f"gates-top: {unit} FAILED: {error}", flush=True)
            return False
        sources += [wrapper, library_wrapper]
        extra_args += [str(archive) for archive in archives]
    filelist = file_lists(units, sources, folder)
    print(f"gates-top: netlists of {' '.join(units)} in the P=4 top level, {module} {testcase}", flush=True)
    started = time.time()
    try:
        run("zm_top", module, BUILD, f"gates_{label}", filelists=(str(filelist),),
            testcase=testcase, extra_args=extra_args, coverage=False)
    except AssertionError as error:
        print(f"gates-top: {' '.join(units)} FAILED after {time.time() - started:.0f} s: {error}", flush=True)
        return False
    print(f"gates-top: {' '.join(units)} passed in {time.time() - started:.0f} s", flush=True)
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", default=UNITS,
                        help="units, or unit/module,module for the unit's top with only those submodules in gates")
    parser.add_argument("--each", action="store_true", help="one top level for each unit instead of one for all")
    parser.add_argument("--netlists", type=Path, default=ROOT / "build" / "syn" / "small")
    parser.add_argument("--jobs", type=int, default=2, help="C++ compile jobs of the Verilator build")
    parser.add_argument("--case", default=SMOKE_CASE,
                        help="module:testcase of the top-level run, the fixed-tap smoke test by default")
    args = parser.parse_args()

    # Compile with fewer jobs than the runner's four, because every job of a
    # netlist build can take more than a gigabyte
    runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
    whole = [unit for unit in args.units if "/" not in unit]
    groups = [([unit], None) for unit in whole] if args.each else [(whole, None)] if whole else []
    for piece in args.units:
        if "/" in piece:
            unit, names = piece.split("/", 1)
            groups.append(([unit], [name for name in names.split(",") if name]))
    failed = [" ".join(units) + (f"/{','.join(names)}" if names is not None else "")
              for units, names in groups if not check(units, args.netlists, args.jobs, names, args.case)]
    if failed:
        sys.exit(f"gates-top: failed: {', '.join(failed)}")
    print(f"gates-top: passed, {len(groups)} top-level runs", flush=True)


if __name__ == "__main__":
    main()
