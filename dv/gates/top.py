#!/usr/bin/env python3
"""Top-level smoke test of the small build with unit netlists in place of their RTL."""

import argparse
import gzip
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

from xcheck import FLOW_HOME, UNITS  # noqa: E402
from zmdv.sim import BUILDS, RTL, run  # noqa: E402

LIBERTY = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"
CELL_LIBS = ["AO_RVT_TT_nldm_211120.lib.gz", "INVBUF_RVT_TT_nldm_220122.lib.gz", "OA_RVT_TT_nldm_211120.lib.gz",
             "SIMPLE_RVT_TT_nldm_211120.lib.gz", "SEQ_RVT_TT_nldm_220123.lib"]
BUILD = BUILDS["small"]

# The netlist leaves some cell outputs open.
VERILATOR_ARGS = ["-Wno-PINMISSING", "-Wno-UNOPTFLAT", "--timescale-override", "1ns/1ps"]


def cell_models(folder):
    """Verilog models of the ASAP7 cells written by Yosys from the liberty functions.

    The flow's own cell models build their flops from UDPs, which Verilator
    updates in the active region, so a flop can pass a new value to the next
    one in the same edge. The liberty-derived flops use nonblocking writes.
    """
    models = folder / "asap7_cells.v"
    if models.exists():
        return models
    folder.mkdir(parents=True, exist_ok=True)
    commands = []
    for name in CELL_LIBS:
        source = LIBERTY / f"asap7sc7p5t_{name}"
        target = folder / source.name.removesuffix(".gz")
        if source.suffix == ".gz":
            target.write_bytes(gzip.decompress(source.read_bytes()))
        else:
            target.write_bytes(source.read_bytes())
        commands.append(f"read_liberty -ignore_miss_func {target}")
    commands.append(f"write_verilog -noattr {models}.tmp")
    subprocess.run(["yosys", "-q", "-p", "; ".join(commands)], check=True)
    Path(f"{models}.tmp").rename(models)
    return models


def unit_folder(unit):
    """Folder of a unit under rtl/, its name without the zm_ prefix."""
    return unit.removeprefix("zm_")


def rtl_parameters(unit):
    """Names of the parameters that the unit's RTL declares."""
    text = (RTL / unit_folder(unit) / f"{unit}.v").read_text()
    header = text[:text.index(");")]
    return re.findall(r"parameter\s+(?:integer\s+)?(\w+)\s*=", header)


def gate_module(netlist, unit, folder):
    """The unit's netlist with the RTL's parameters on its top and its other modules renamed."""
    text = netlist.read_text()
    inner = [name for name in re.findall(r"^module (\w+)\s*\(", text, re.M) if name != unit]

    # Rename the kept submodules, which would clash with RTL modules of the same name
    for name in inner:
        text = re.sub(rf"^module {name}\s*\(", f"module zm_gl_{name}(", text, flags=re.M)
        text = re.sub(rf"^(\s+){name}(\s+\S+\s*\()", rf"\1zm_gl_{name}\2", text, flags=re.M)

    # Take the parameters of the RTL instance and refuse any other build
    names = rtl_parameters(unit)
    values = {name: BUILD[name] for name in names if name in BUILD}
    missing = [name for name in names if name not in BUILD]
    header = ", ".join(f"parameter {name} = {value}" for name, value in values.items())
    header += "".join(f", parameter {name} = 0" for name in missing)
    if header.startswith(", "):
        header = header[2:]
    if header:
        text, count = re.subn(rf"^module {unit}\s*\(", f"module {unit} #({header}) (", text, count=1, flags=re.M)
        if count != 1:
            raise ValueError(f"no module {unit} in {netlist}")
        checks = " || ".join(f"{name} != {value}" for name, value in values.items())
        guard = (f"\n  initial if ({checks}) $fatal(1, \"{unit}: netlist of the small build only\");\n"
                 if checks else "\n")
        end = text.index(";", text.index(f"module {unit} #(")) + 1
        text = text[:end] + guard + text[end:]
    path = folder / f"{unit}_gates.v"
    path.write_text(text)
    return path


def file_lists(gates, folder):
    """zm.f and zm_sva.f of the top level with the RTL and checkers of some units replaced by their netlists."""
    models = [cell_models(ROOT / "build" / "gates" / "cells")]
    replaced = {unit_folder(unit) for unit in gates}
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
            lines += [str(path) for path in gates.values()] + [str(model) for model in models]
        (folder / name).write_text("\n".join(lines) + "\n")
    return folder / "zm.f"


def check(units, netlists):
    """Build the top level with the units' netlists and run the smoke test on it."""
    label = "_".join(unit[3:] for unit in units)
    folder = ROOT / "build" / "gates" / "top" / label
    folder.mkdir(parents=True, exist_ok=True)
    gates = {}
    for unit in units:
        netlist = netlists / unit / "netlist.v"
        if not netlist.exists():
            print(f"gates-top: {unit} has no netlist at {netlist}", flush=True)
            return False
        gates[unit] = gate_module(netlist, unit, folder)
    filelist = file_lists(gates, folder)
    print(f"gates-top: netlists of {' '.join(units)} in the P=4 top level, smoke test with fixed taps", flush=True)
    started = time.time()
    try:
        run("zm_top", "top.top_smoke", BUILD, f"gates_{label}", filelists=(str(filelist),),
            testcase="SmokeAcquire", extra_args=VERILATOR_ARGS, coverage=False)
    except AssertionError as error:
        print(f"gates-top: {' '.join(units)} FAILED after {time.time() - started:.0f} s: {error}", flush=True)
        return False
    print(f"gates-top: {' '.join(units)} passed in {time.time() - started:.0f} s", flush=True)
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", default=UNITS)
    parser.add_argument("--each", action="store_true", help="one top level for each unit instead of one for all")
    parser.add_argument("--netlists", type=Path, default=ROOT / "build" / "syn" / "small")
    args = parser.parse_args()
    groups = [[unit] for unit in args.units] if args.each else [args.units]
    failed = [" ".join(group) for group in groups if not check(group, args.netlists)]
    if failed:
        sys.exit(f"gates-top: failed: {', '.join(failed)}")
    print(f"gates-top: passed, {len(groups)} top-level runs", flush=True)


if __name__ == "__main__":
    main()
