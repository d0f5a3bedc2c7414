"""Boundary recorder bound into zm_top.

The recorder is a SystemVerilog module, written for each build from the
signal lists of the unit models, that samples the zm_top nets on every
falling clock edge and writes them to two text files in the run folder. The
bench reads the files back in batches instead of reading the nets through
VPI on every clock.

Each line is ``<cycle> <group> <hex>``, where cycle counts the falling
edges before it. A falling edge sees what a VPI read in the read-only phase
after the rising edge before it sees, because the bench writes its inputs
on rising edges only. Group 0 of the probe file holds every unqualified net
and is written when it changes; every other group holds the payloads of one
qualifier and is written in the clocks where the qualifier is high.
"""

import json
import os
import re
from pathlib import Path

INSTANCE = "u_zm_probe_rec"
MODULE = "zm_probe_rec"
PROBE_FILE = "probe.rec"
BENCH_FILE = "bench.rec"

# streams that the bench itself reads: qualifier and payload
BENCH_GROUPS = (
    ("llr_valid", ("llr_sof", "llr_format", "llr_data")),
    ("cp_valid", ("cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag")),
    ("synth_valid", ("synth_freq",)),
)

_DECLARATION = re.compile(r"^\s*(?:input|output)?\s*(?:wire|reg)\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)\s*[;,]?\s*$")


def top_nets(top_file):
    """Names of the ports and nets declared in zm_top, one declaration a line."""
    names = []
    for line in Path(top_file).read_text().split("\n"):
        match = _DECLARATION.match(line.split("//")[0])
        if match:
            names.append(match.group(1))
    return names


def spec(top_file, names, qualifier):
    """Groups of the recorder: the unqualified nets, then one group per qualifier."""
    declared = set(top_nets(top_file))
    present = [n for n in dict.fromkeys(names) if n in declared]
    control = [n for n in present if n not in qualifier]
    groups = {}
    for name in present:
        if name in qualifier and qualifier[name] in declared:
            groups.setdefault(qualifier[name], []).append(name)
    for valid in groups:
        if valid not in control:
            control.append(valid)
    bench = [(valid, list(payload)) for valid, payload in BENCH_GROUPS
             if valid in declared and all(n in declared for n in payload)]
    return {
        "control": control,
        "groups": [[valid, payload] for valid, payload in groups.items()],
        "bench": [[valid, payload] for valid, payload in bench],
    }


def _concat(names):
    return "{" + ", ".join(names) + "}"


def source(layout):
    """SystemVerilog text of the recorder module and its bind statement."""
    groups = [("control", None, layout["control"])]
    groups += [(f"probe_{k}", valid, payload) for k, (valid, payload) in enumerate(layout["groups"], 1)]
    bench = [(f"bench_{k}", valid, payload) for k, (valid, payload) in enumerate(layout["bench"])]
    params, ports, binds, conns = [], ["    input logic clk"], [], [".clk(clk)"]
    for name, valid, payload in groups + bench:
        width = f"W_{name.upper()}"
        params.append(f"    parameter int {width} = 1")
        binds.append(f".{width}($bits({_concat(payload)}))")
        if valid is not None:
            ports.append(f"    input logic {name}_valid")
            conns.append(f".{name}_valid({valid})")
        ports.append(f"    input logic [{width}-1:0] {name}")
        conns.append(f".{name}({_concat(payload)})")
    lines = [
        "// Boundary recorder of zm_top",
        "",
        f"module {MODULE} #(",
        ",\n".join(params),
        ") (",
        ",\n".join(ports),
        ");",
        "",
        "  integer probe_fd;",
        "  integer bench_fd;",
        "  longint cycle  /* verilator public_flat_rd */;",
        "  longint rises  /* verilator public_flat_rd */;",
        "  logic probe_on  /* verilator public_flat_rw */;",
        "  logic probe_first;",
        "  logic [W_CONTROL-1:0] control_last;",
        "",
        "  // open the files in the run folder",
        "  initial begin",
        f"    probe_fd = $fopen(\"{PROBE_FILE}\", \"w\");",
        f"    bench_fd = $fopen(\"{BENCH_FILE}\", \"w\");",
        "    cycle = 0;",
        "    rises = 0;",
        "    probe_on = 1'b0;",
        "    probe_first = 1'b1;",
        "    control_last = '0;",
        "  end",
        "",
        "  // count rising edges",
        "  always @(posedge clk) begin",
        "    rises <= rises + 1;",
        "  end",
        "",
        "  // write the probed nets",
        "  always @(negedge clk) begin",
        "    if (probe_on) begin",
        "      if (probe_first || control != control_last) begin",
        "        $fwrite(probe_fd, \"%0d 0 %h\\n\", cycle, control);",
        "      end",
    ]
    for index, (name, _, _) in enumerate(groups[1:], 1):
        lines += [
            f"      if ({name}_valid) begin",
            f"        $fwrite(probe_fd, \"%0d {index} %h\\n\", cycle, {name});",
            "      end",
        ]
    lines += [
        "      $fflush(probe_fd);",
        "    end",
        "    probe_first <= probe_first && !probe_on;",
        "    control_last <= control;",
        "",
        "    // write the streams of the bench",
    ]
    for index, (name, _, _) in enumerate(bench):
        lines += [
            f"    if ({name}_valid) begin",
            f"      $fwrite(bench_fd, \"%0d {index} %h\\n\", cycle, {name});",
            "    end",
        ]
    lines += [
        "    $fflush(bench_fd);",
        "    cycle <= cycle + 1;",
        "  end",
        "",
        "endmodule",
        "",
        f"bind zm_top {MODULE} #(",
        "    " + ",\n    ".join(binds),
        f") {INSTANCE} (",
        "    " + ",\n    ".join(conns),
        ");",
        "",
    ]
    return "\n".join(lines)


def write(folder, tag, top_file, names, qualifier):
    """Write the recorder source and its layout for one build; return both paths."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    layout = spec(top_file, names, qualifier)
    paths = (folder / f"{MODULE}_{tag}.sv", folder / f"{MODULE}_{tag}.json")
    for path, text in zip(paths, (source(layout), json.dumps(layout, indent=1))):
        if not path.exists() or path.read_text() != text:
            # write through a temporary file, as parallel workers build at once
            temporary = path.with_name(f"{path.name}.{os.getpid()}")
            temporary.write_text(text)
            os.replace(temporary, path)
    return paths


def layout_of_run():
    """Layout of the recorder in the running simulation, or None without one."""
    path = os.environ.get("ZM_RECORDER")
    if not path:
        return None
    return json.loads(Path(path).read_text())


def present(dut):
    """The recorder instance of a zm_top simulation, or None."""
    if layout_of_run() is None:
        return None
    return getattr(dut, INSTANCE, None)


def cycle(dut):
    """Number of lines-cycles that the recorder has written so far."""
    return int(getattr(dut, INSTANCE).cycle.value)


def next_cycle(dut):
    """Recorder cycle that holds the read-only phase of the next rising edge.

    A coroutine started now sees that edge first, whether it starts in a
    rising or falling edge callback or between edges. Only between a falling
    edge and the next rising edge has the falling edge of this clock been
    written already.
    """
    instance = getattr(dut, INSTANCE)
    falls = int(instance.cycle.value)
    low = not int(dut.clk.value) and int(instance.rises.value) == falls
    return falls if low else falls + 1


class Tail:
    """Reads the complete lines that a recorder file gained since the last read."""

    def __init__(self, path):
        self.path = Path(path)
        self.handle = None
        self.partial = b""

    def open(self):
        if self.handle is None and self.path.exists():
            self.handle = open(self.path, "rb")

    def lines(self):
        self.open()
        if self.handle is None:
            return []
        data = self.partial + self.handle.read()
        if not data:
            return []
        end = data.rfind(b"\n") + 1
        self.partial = data[end:]
        return data[:end].split(b"\n")[:-1]

    def close(self):
        if self.handle is not None:
            self.handle.close()
            self.handle = None


class Fields:
    """Splits a group value into its nets, given the net widths."""

    def __init__(self, names, widths):
        self.names = list(names)
        self.slices = []
        shift = sum(widths)
        for name, width in zip(names, widths):
            shift -= width
            self.slices.append((name, shift, (1 << width) - 1))

    def split(self, value):
        return {name: (value >> shift) & mask for name, shift, mask in self.slices}


def widths(dut, names):
    return [len(getattr(dut, name)) for name in names]
