"""Boundary recorder bound into zm_top.

The recorder is a SystemVerilog module, written for each build from the
signal lists of the unit models, that samples the zm_top nets on every
falling clock edge and writes them to two binary files in the run folder.
The bench reads the files back in batches instead of reading the nets
through VPI on every clock.

A record is the falling-edge count before it (64 bits), a mask of the
groups that follow (32 bits) and the value of each of those groups in
mask order, each one little-endian and padded to whole 32-bit words, as
``$fwrite`` writes ``%u``. A falling edge sees what a VPI read in the
read-only phase after the rising edge before it sees, because the bench
writes its inputs on rising edges only. Group 0 of the probe file holds
every unqualified net and is written when it changes; every other group
holds the payloads of one qualifier and is written in the clocks where the
qualifier is high.
"""

import json
import os
import re
import threading
from pathlib import Path

import numpy as np

INSTANCE = "u_zm_probe_rec"
MODULE = "zm_probe_rec"
PROBE_FILE = "probe.rec"
BENCH_FILE = "bench.rec"
# bits of the group mask of a record
MASK_W = 32

# streams that the bench itself reads: qualifier and payload
BENCH_GROUPS = (
    ("llr_valid", ("llr_sof", "llr_format", "llr_data")),
    ("cp_valid", ("cp_xi", "cp_xq", "cp_yi", "cp_yq", "cp_tag")),
    ("synth_valid", ("synth_freq",)),
)

# bench harness around zm_top and its instances
HARNESS = "zm_top_tb"
PLAYER_INSTANCE = "u_zm_adc_player"
TOP_INSTANCE = "u_zm_top"
ADC_PORTS = ("adc_valid", "adc_xi", "adc_xq", "adc_yi", "adc_yq")
_PORT = re.compile(r"^\s*(input|output)\s+wire\s*(\[[^\]]*\])?\s*(\w+)\s*,?\s*$")
_PARAMETER = re.compile(r"^\s*parameter\s+(\w+)\s*=")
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
        "ports": [m.group(3) for m in map(_PORT.match, _header(top_file).split("\n")) if m],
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
    assert len(groups) <= MASK_W and len(bench) <= MASK_W, "more recorder groups than mask bits"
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
    probe_mask = _concat([f"{name}_valid" for name, _, _ in reversed(groups[1:])]
                         + ["probe_first || control != control_last"])
    bench_mask = _concat([f"{name}_valid" for name, _, _ in reversed(bench)])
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
        f"  logic [{MASK_W - 1}:0] probe_mask;",
        f"  logic [{MASK_W - 1}:0] bench_mask;",
        "",
        "  // open the files in the run folder",
        "  initial begin",
        f"    probe_fd = $fopen(\"{PROBE_FILE}\", \"wb\");",
        f"    bench_fd = $fopen(\"{BENCH_FILE}\", \"wb\");",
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
        "  // select the groups of this clock",
        "  always_comb begin",
        f"    probe_mask = {MASK_W}'({probe_mask});",
        f"    bench_mask = {MASK_W}'({bench_mask});",
        "  end",
        "",
        "  // write the probed nets",
        "  always @(negedge clk) begin",
        "    if (probe_on && probe_mask != 0) begin",
        "      $fwrite(probe_fd, \"%u%u\", cycle, probe_mask);",
    ]
    for index, (name, _, _) in enumerate(groups):
        lines += [
            f"      if (probe_mask[{index}]) begin",
            f"        $fwrite(probe_fd, \"%u\", {name});",
            "      end",
        ]
    lines += [
        "      $fflush(probe_fd);",
        "    end",
        "    probe_first <= probe_first && !probe_on;",
        "    control_last <= control;",
        "",
        "    // write the streams of the bench",
        "    if (bench_mask != 0) begin",
        "      $fwrite(bench_fd, \"%u%u\", cycle, bench_mask);",
    ]
    for index, (name, _, _) in enumerate(bench):
        lines += [
            f"      if (bench_mask[{index}]) begin",
            f"        $fwrite(bench_fd, \"%u\", {name});",
            "      end",
        ]
    lines += [
        "      $fflush(bench_fd);",
        "    end",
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


def _header(top_file):
    """Parameter and port declarations of zm_top."""
    text = Path(top_file).read_text()
    return text[text.index("module zm_top"): text.index(");") + 2]


def harness_source(top_file):
    """SystemVerilog text of the bench harness: zm_top with the ADC player in front of its ADC ports.

    The harness copies the parameter and port declarations of zm_top, so
    the bench writes and reads the same ports by the same names.
    """
    header = _header(top_file)
    parameters = [m.group(1) for m in map(_PARAMETER.match, header.split("\n")) if m]
    ports = [m.group(3) for m in map(_PORT.match, header.split("\n")) if m]
    ranges = {m.group(3): m.group(2) or "" for m in map(_PORT.match, header.split("\n")) if m}
    player = [f".port_{name[4:]}({name})" for name in ADC_PORTS]
    player += [f".{name}(play_{name[4:]})" for name in ADC_PORTS]
    top = [f".{name}(play_{name[4:]})" if name in ADC_PORTS else f".{name}({name})" for name in ports]
    lines = [
        "// Bench harness of zm_top",
        "",
        header.replace("module zm_top", f"module {HARNESS}", 1),
        "",
    ]
    lines += [f"  wire {ranges[name]} play_{name[4:]};".replace("wire  ", "wire ") for name in ADC_PORTS]
    lines += [
        "",
        "  zm_adc_player #(",
        "      .P(P)",
        f"  ) {PLAYER_INSTANCE} (",
        "      .clk(clk),",
        "      .rst_n(rst_n),",
        "      " + ",\n      ".join(player),
        "  );",
        "",
        "  zm_top #(",
        "      " + ",\n      ".join(f".{name}({name})" for name in parameters),
        f"  ) {TOP_INSTANCE} (",
        "      " + ",\n      ".join(top),
        "  );",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def write(folder, tag, top_file, names, qualifier):
    """Write the recorder source, its layout and the harness for one build; return the three paths."""
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    layout = spec(top_file, names, qualifier)
    paths = (folder / f"{MODULE}_{tag}.sv", folder / f"{MODULE}_{tag}.json", folder / f"{HARNESS}_{tag}.sv")
    texts = (source(layout), json.dumps(layout, indent=1), harness_source(top_file))
    for path, text in zip(paths, texts):
        if not path.exists() or path.read_text() != text:
            # write through a temporary file, as parallel workers and the
            # threads of one worker (the acquisition target) build at once
            temporary = path.with_name(f"{path.name}.{os.getpid()}.{threading.get_ident()}")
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


class Reader:
    """Reads the whole records that a recorder file gained since the last read.

    sizes gives the bit width of each group of the file, in mask order.
    """

    def __init__(self, path, sizes):
        self.path = Path(path)
        self.handle = None
        self.partial = b""
        self.nbytes = [4 * ((width + 31) // 32) for width in sizes]
        self.layouts = {}

    def open(self):
        if self.handle is None and self.path.exists():
            self.handle = open(self.path, "rb")

    def _layout(self, mask):
        """Groups of a mask with the byte offset and size of each, and the record length."""
        layout = self.layouts.get(mask)
        if layout is None:
            entries, offset = [], 12
            for group, nbytes in enumerate(self.nbytes):
                if mask >> group & 1:
                    entries.append((group, offset, offset + nbytes))
                    offset += nbytes
            layout = self.layouts[mask] = (entries, offset)
        return layout

    def batches(self):
        """New records as a list of cycles and, per group, the record numbers and payload bytes.

        The payloads of a group come as a uint8 array with one row per
        record that holds the group.
        """
        self.open()
        if self.handle is None:
            return [], {}
        data = self.partial + self.handle.read()
        view = memoryview(data)
        size = len(data)
        cycles = []
        numbers = {}
        slices = {}
        position = 0
        from_bytes = int.from_bytes
        while position + 12 <= size:
            entries, length = self._layout(from_bytes(view[position + 8: position + 12], "little"))
            if position + length > size:
                break
            number = len(cycles)
            cycles.append(from_bytes(view[position: position + 8], "little"))
            for group, first, last in entries:
                numbers.setdefault(group, []).append(number)
                slices.setdefault(group, []).append(view[position + first: position + last])
            position += length
        self.partial = data[position:]
        groups = {}
        for group, parts in slices.items():
            rows = np.frombuffer(b"".join(parts), dtype=np.uint8).reshape(len(parts), self.nbytes[group])
            groups[group] = (numbers[group], rows)
        return cycles, groups

    def records(self):
        """New records as (cycle, {group: value}), values as unsigned integers."""
        self.open()
        if self.handle is None:
            return []
        data = self.partial + self.handle.read()
        view = memoryview(data)
        size = len(data)
        records = []
        position = 0
        from_bytes = int.from_bytes
        while position + 12 <= size:
            cycle = from_bytes(view[position: position + 8], "little")
            entries, length = self._layout(from_bytes(view[position + 8: position + 12], "little"))
            if position + length > size:
                break
            records.append((cycle, {group: from_bytes(view[position + first: position + last], "little")
                                    for group, first, last in entries}))
            position += length
        self.partial = data[position:]
        return records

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

    def columns(self, rows, names=None):
        """Values of the given nets (all by default) in every row of little-endian payload bytes.

        Returns a dict of lists of Python integers, one entry per row.
        Nets up to 56 bits wide are cut out with NumPy, wider ones one row
        at a time.
        """
        wanted = set(self.names if names is None else names)
        count = rows.shape[0]
        padded = np.zeros((count, rows.shape[1] + 8), dtype=np.uint8)
        padded[:, :rows.shape[1]] = rows
        out = {}
        lines = None
        for name, shift, mask in self.slices:
            if name not in wanted:
                continue
            first, offset = divmod(shift, 8)
            if mask.bit_length() <= 56:
                words = np.ascontiguousarray(padded[:, first: first + 8]).view("<u8").reshape(count)
                out[name] = ((words >> np.uint64(offset)) & np.uint64(mask)).tolist()
            else:
                if lines is None:
                    lines = [bytes(row) for row in rows]
                last = (shift + mask.bit_length() + 7) // 8
                out[name] = [(int.from_bytes(line[first:last], "little") >> offset) & mask for line in lines]
        return out


def widths(dut, names):
    return [len(getattr(dut, name)) for name in names]
