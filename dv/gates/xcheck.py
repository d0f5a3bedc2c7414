#!/usr/bin/env python3
"""Gate-level reset check of the small build's unit netlists in Icarus."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
UNITS = [
    "zm_ctl", "zm_ingress", "zm_cdeq", "zm_tr", "zm_mimo", "zm_adapt",
    "zm_sync", "zm_foe", "zm_cpr", "zm_demap", "zm_mon",
]
RESET_CYCLES = 8
RUN_CYCLES = 32

# Modules replaced by a source of X on every output. Unknown inputs can only
# make more outputs unknown, so a pass holds for the real module too. The
# four mimo filter lanes are 1.9 million cells, more than Icarus can hold
# on the shared machine. zm_adapt is 2.9 million cells, of which the FIR
# block sums, the regressor history, the error back-rotation and the
# tracker and rotation steps (datapath without reset) are 2.4 million.
X_SOURCES = {
    "zm_mimo": ("zm_mimo_lane_",),
    "zm_adapt": ("zm_adapt_grad_coef_", "zm_adapt_hist_", "zm_adapt_back_", "zm_adapt_matmul_",
                 "zm_adapt_norm_", "zm_adapt_rot_", "zm_adapt_trk_"),
}

# Tags that their unit specification leaves undefined while the valid is low
QUALIFIED = {"cp_tag": "cp_valid", "cp_pre_tag": "cp_pre_valid", "fo_tag": "fo_valid"}

# Outputs that carry control rather than data
CONTROL = re.compile(r"(valid|sof|tok|tag|regs|state|status|cause|irq|pready|pslverr|lock|los|slip|req|err|flag|busy|done|clear)")


def ports(netlist, top):
    """Direction, width and name of each port of the top module."""
    text = netlist.read_text()
    start = re.search(rf"^module {top}\s*\(", text, re.M)
    if not start:
        raise ValueError(f"no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(\[(\d+):(\d+)\]\s+)?(\S+);", body, re.M):
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        found.append((match.group(1), width, match.group(5)))
    if not found:
        raise ValueError(f"no ports of {top} in {netlist}")
    return found


def x_sources(text, top, prefixes):
    """The netlist with each module named by a prefix emptied to X outputs, and unused modules dropped."""
    modules = {}
    for chunk in text.split("endmodule\n"):
        match = re.search(r"^module (\S+)\(", chunk, re.M)
        if match:
            modules[match.group(1)] = chunk[match.start():]
    for name in list(modules):
        if name.startswith(prefixes):
            body = modules[name]
            header = body[:body.index(";\n") + 2]
            lines = [header]
            for match in re.finditer(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\S+);", body, re.M):
                lines.append(match.group(0).strip("\n"))
                if match.group(1) == "output":
                    lines.append(f"  assign {match.group(3)} = 'bx;")
            modules[name] = "\n".join(lines) + "\n"

    # Keep the modules that the top still reaches
    kept, pending = set(), [top]
    while pending:
        name = pending.pop()
        if name in kept or name not in modules:
            continue
        kept.add(name)
        pending += re.findall(r"^\s+(\S+)\s+\S+\s*\(", modules[name], re.M)
    return "".join(modules[name] + "endmodule\n" for name in modules if name in kept)


def qualifier(name, outputs):
    """The valid that qualifies a tag output, or None when the output is always defined."""
    valid = QUALIFIED.get(name)
    return valid if valid in outputs else None


def bench(top, port_list):
    """A testbench that holds reset from X, releases it and checks the control outputs."""
    names = {name for _, _, name in port_list}
    outputs = {name for direction, _, name in port_list if direction == "output"}
    control = [(width, name) for direction, width, name in port_list
               if direction == "output" and (width == 1 or CONTROL.search(name))]
    lines = ["`timescale 1ns/10ps", "module zm_gates_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    for direction, width, name in port_list:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        value = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{value};")
    lines.append("  integer errors = 0;")
    lines.append("  integer cycle;")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines.append("  );")
    lines.append("  always #5 clk = ~clk;")
    lines.append("  task check;")
    lines.append("    begin")
    for width, name in control:
        valid = qualifier(name, outputs)
        condition = f"^{name} === 1'bx" if valid is None else f"{valid} === 1'b1 && ^{name} === 1'bx"
        lines.append(f"      if ({condition}) begin")
        lines.append(f"        if (errors < 20) $display(\"xcheck: {top} {name} unknown at cycle %0d: %b\", cycle, {name});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge clk);")
    lines.append("    @(negedge clk) rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {RUN_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk) check;")
    lines.append("    end")
    if {"psel", "penable", "paddr", "prdata"} <= names:
        # read register 0 and check the response of the access
        lines.append("    psel = 1'b1;")
        lines.append("    @(negedge clk) penable = 1'b1;")
        lines.append("    cycle = cycle + 1;")
        lines.append("    while (pready !== 1'b1 && cycle < 64) begin")
        lines.append("      @(negedge clk) check;")
        lines.append("      cycle = cycle + 1;")
        lines.append("    end")
        lines.append("    if (pready !== 1'b1 || ^prdata === 1'bx || pslverr !== 1'b0) begin")
        lines.append(f"      $display(\"xcheck: {top} APB read of 0: pready %b pslverr %b prdata %h\", pready, pslverr, prdata);")
        lines.append("      errors = errors + 1;")
        lines.append("    end")
        lines.append("    @(negedge clk) psel = 1'b0;")
        lines.append("    penable = 1'b0;")
        lines.append("    @(negedge clk) check;")
    lines.append(f"    $display(\"xcheck: {top} {len(control)} control outputs, %0d unknown\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", control


def run(top, netlist, folder):
    """Build and run one unit's bench; True when every control output is known."""
    folder.mkdir(parents=True, exist_ok=True)
    port_list = ports(netlist, top)
    text, control = bench(top, port_list)
    if not control:
        print(f"xcheck: {top} has no control output", flush=True)
        return False
    outputs = {name for direction, _, name in port_list if direction == "output"}
    for _, name in control:
        valid = qualifier(name, outputs)
        if valid is not None:
            print(f"xcheck: {top} {name} is checked while {valid} is high", flush=True)
    tb = folder / "tb.v"
    tb.write_text(text)
    if top in X_SOURCES:
        print(f"xcheck: {top} modules {' '.join(X_SOURCES[top])}* drive X on every output", flush=True)
        reduced = folder / "netlist.v"
        reduced.write_text(x_sources(netlist.read_text(), top, X_SOURCES[top]))
        netlist = reduced
    models = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    macros = sorted((ROOT / "rtl" / "common" / "macros").glob("fakeram7_*.v"))
    binary = folder / "sim.vvp"
    command = ["iverilog", "-g2005", "-o", str(binary), "-s", "zm_gates_tb", str(tb), str(netlist)]
    command += [str(path) for path in models + macros]
    build = subprocess.run(command, capture_output=True, text=True)
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        print(f"xcheck: {top} does not build", flush=True)
        return False
    result = subprocess.run(["vvp", "-n", str(binary)], capture_output=True, text=True)
    (folder / "sim.log").write_text(result.stdout + result.stderr)
    for line in result.stdout.split("\n"):
        if line.startswith("xcheck:"):
            print(line, flush=True)
    summary = re.search(rf"xcheck: {top} \d+ control outputs, (\d+) unknown", result.stdout)
    return result.returncode == 0 and summary is not None and summary.group(1) == "0"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", default=UNITS)
    parser.add_argument("--netlists", type=Path, default=ROOT / "build" / "syn" / "small")
    args = parser.parse_args()
    failed = []
    for top in args.units:
        netlist = args.netlists / top / "netlist.v"
        print(f"xcheck: {top} from {netlist}", flush=True)
        if not netlist.exists():
            print(f"xcheck: {top} has no netlist", flush=True)
            failed.append(top)
            continue
        if not run(top, netlist, ROOT / "build" / "gates" / top):
            failed.append(top)
    if failed:
        sys.exit(f"xcheck: failed: {' '.join(failed)}")
    print(f"xcheck: passed, {len(args.units)} units", flush=True)


if __name__ == "__main__":
    main()
