#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

UNITS = [
    "ctl",
    "ingress",
    "cdeq",
    "tr",
    "mimo",
    "adapt",
    "sync",
    "foe",
    "cpr",
    "demap",
    "mon",
    "common",
]

# Test that must catch a fault in each unit. Units without a testbench of
# their own are caught at the top level.
TESTS = {
    "ctl": "dv/tests/test_ctl.py::test_ctl_apb[main] dv/tests/test_ctl.py::test_ctl_commit[main] "
    "dv/tests/test_ctl.py::test_ctl_seq[main]",
    "common": "dv/tests/test_common.py",
    "cdeq": "dv/tests/test_cdeq.py::test_cdeq[8-identity] dv/tests/test_cdeq.py::test_cdeq[8-overlap_save] dv/tests/test_cdeq.py::test_cdeq[8-bank_switch] dv/tests/test_cdeq.py::test_cdeq[8-window] dv/tests/test_cdeq.py::test_cdeq[8-reset_in_traffic]",
    "cpr": "dv/tests/test_cpr.py::test_cpr_main",
    "ingress": "dv/tests/test_ingress_unit.py",
    "tr": "dv/tests/test_tr_unit.py",
    "sync": "dv/tests/test_sync_unit.py",
    "foe": "dv/tests/test_foe_unit.py",
    "mimo": "dv/tests/test_mimo_unit.py",
    "adapt": "dv/tests/test_adapt_unit.py",
    "mon": "dv/tests/test_mon_unit.py::test_mon_unit",
}
TOP_TEST = "dv/tests/test_top_acquire.py"

# shared modules that the shared-module tests do not instantiate
FILE_TESTS = {
    "rtl/common/zm_rst_sync.v": "dv/tests/test_top_traffic.py::test_top_traffic[ResetMidTraffic]",
}

HEADER = (
    "# Deliberate test bugs. Every row is a one-line fault that dv/mutants/run.py "
    "applies to a copy of rtl/ to show that its test fails. No row is a change to the design."
)
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

SKIP_WORDS = (
    "module",
    "endmodule",
    "input",
    "output",
    "inout",
    "wire",
    "reg",
    "integer",
    "genvar",
    "localparam",
    "parameter",
    "function",
    "endfunction",
    "generate",
    "endgenerate",
    "begin",
    "end",
    "endcase",
    "always",
    "initial",
    "for",
    "`",
)

CONTROL_NAMES = re.compile(
    r"(state|count|cnt|valid|tok|flag|_en\b|enable|lock|done|busy|req|ack|sel|armed|pend|hit|"
    r"slip|mark|clear|reseed|found|start|last|first|_we\b|addr|ptr|timeout|settle|err|miss|"
    r"phase_idx|index|idx|beat|live|fill|full|empty|run|hold|stall|trig)",
    re.IGNORECASE,
)
CONTROL_SYNTAX = re.compile(r"\bif\s*\(|\bcase\b|==|!=|&&|\|\||(?<![<>=!])[<>](?![<>=])|>=")


def code_part(text):
    """Text of a source line without its trailing comment."""
    return text.split("//", 1)[0].rstrip()


def mutable_mask(text):
    """Per character, whether an operator there may be changed.

    Bit selects, widths and the assignment operator are left alone.
    """
    mask = [True] * len(text)
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth > 0:
            mask[index] = False
        if char == "]":
            depth = max(0, depth - 1)
    assign = re.match(
        r"^\s*([\w']+(\s*,\s*[\w']+)*\s*:\s*)?(assign\s+)?"
        r"(\{[^}]*\}|[A-Za-z_]\w*(\s*\[[^\]]*\])*)\s*(<=|=)(?!=)",
        text,
    )
    if assign:
        for index in range(assign.start(6), assign.end(6)):
            mask[index] = False
    for repeat in re.finditer(r"(?=(\{[^{}]*\{))", text):
        for index in range(repeat.start(1), repeat.end(1)):
            mask[index] = False
    return mask


def replace_first(text, pattern, new, mask):
    """Replace the first match of pattern that lies wholly in the mask."""
    for match in re.finditer(pattern, text):
        if all(mask[match.start() : match.end()]):
            return text[: match.start()] + new(match) + text[match.end() :]
    return None


def op_swap(pattern, new):
    return lambda text, mask: replace_first(text, pattern, lambda m: new, mask)


def op_ternary(text, mask):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;", text)
    if not match or not all(mask[match.start() : match.end()]):
        return None
    first, second = match.group(1), match.group(2)
    if first.count("(") != first.count(")") or second.count("(") != second.count(")"):
        return None
    return text[: match.start()] + f"? {second} : {first};" + text[match.end() :]


def op_invert_if(text, mask):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                inner = text[match.end() : index]
                return text[: match.end()] + f"!({inner})" + text[index:]
    return None


def op_constant(text, mask):
    def bump(match):
        width, base, digits = int(match.group(1)), match.group(2), match.group(3)
        value = (int(digits, 16 if base == "h" else 10) + 1) % (1 << width)
        return f"{width}'{base}{value:x}" if base == "h" else f"{width}'d{value}"

    result = replace_first(text, r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", bump, mask)
    if result is None:
        result = replace_first(
            text, r"(?<![\w'.])(\d+)(?![\w'.])", lambda m: str(int(m.group(1)) + 1), mask
        )
    return result


def op_drop_term(text, mask):
    return replace_first(
        text, r"\s[+-]\s+[A-Za-z_]\w*(\[[^\]]*\])?(?=\s*[;)])", lambda m: "", mask
    )


def op_stuck(text, mask):
    result = replace_first(text, r"1'b0", lambda m: "1'b1", mask)
    if result is None:
        result = replace_first(text, r"1'b1", lambda m: "1'b0", mask)
    return result


def op_drop_not(text, mask):
    return replace_first(text, r"!(?!=)(?=[A-Za-z_(])", lambda m: "", mask)


# fixed operator list, in the order in which a line's choices are numbered
OPERATORS = [
    ("eq_to_ne", op_swap(r" == ", " != ")),
    ("ne_to_eq", op_swap(r" != ", " == ")),
    ("lt_to_le", op_swap(r" < (?!=)", " <= ")),
    ("le_to_lt", op_swap(r" <= ", " < ")),
    ("gt_to_ge", op_swap(r" > (?!=)", " >= ")),
    ("ge_to_gt", op_swap(r" >= ", " > ")),
    ("and_to_or", op_swap(r" && ", " || ")),
    ("or_to_and", op_swap(r" \|\| ", " && ")),
    ("bitand_to_or", op_swap(r" & ", " | ")),
    ("bitor_to_and", op_swap(r" \| ", " & ")),
    ("xor_to_xnor", op_swap(r" \^ ", " ~^ ")),
    ("add_to_sub", op_swap(r" \+ ", " - ")),
    ("sub_to_add", op_swap(r" - ", " + ")),
    ("arith_to_logic_shift", op_swap(r">>>", ">>")),
    ("swap_ternary", op_ternary),
    ("invert_if", op_invert_if),
    ("drop_not", op_drop_not),
    ("off_by_one", op_constant),
    ("drop_term", op_drop_term),
    ("stuck_at", op_stuck),
]


def candidate_lines(path):
    """Statement lines of one RTL file that an operator applies to."""
    lines = path.read_text().split("\n")
    in_header = False
    in_block_comment = False
    depth = 0
    reset_depth = None
    for number, raw in enumerate(lines, start=1):
        text = code_part(raw)
        stripped = text.strip()

        # skip reset branches, whose values the reset tests cover
        opened = len(re.findall(r"\bbegin\b", text))
        closed = len(re.findall(r"\bend\b", text))
        depth_before = depth
        depth += opened - closed
        if reset_depth is not None:
            if depth_before - closed <= reset_depth:
                reset_depth = None
            continue
        if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)", stripped):
            if opened:
                reset_depth = depth_before
            continue
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("module"):
            in_header = not stripped.endswith(";")
            continue
        if in_header:
            if stripped.startswith(");") or stripped.endswith(");"):
                in_header = False
            continue
        if not stripped:
            continue
        first = re.split(r"[\s(\[:;]", stripped, maxsplit=1)[0]
        if first in SKIP_WORDS or stripped.startswith("`") or stripped.startswith("."):
            continue
        if stripped.startswith(")") or stripped.endswith("(") or stripped.startswith("#"):
            continue
        if re.match(r"^(else\b.*begin|end\b|default\s*:\s*(begin)?$)", stripped):
            continue
        if re.search(r"\bbegin\s*:", stripped):
            continue
        yield number, raw


def classify(unit, text):
    if unit == "ctl":
        return "control"
    code = code_part(text)
    if CONTROL_SYNTAX.search(code):
        return "control"
    target = re.match(r"^\s*(assign\s+)?([A-Za-z_]\w*)", code)
    if target and CONTROL_NAMES.search(target.group(2)):
        return "control"
    return "data"


def mutate(text, key):
    """Pick one applicable operator for a line, the same one on every run."""
    mask = mutable_mask(text)
    choices = []
    for name, operator in OPERATORS:
        result = operator(text, mask)
        if result is not None and result != text:
            choices.append((name, result))
    if not choices:
        return None
    digest = int(hashlib.sha256(key.encode()).hexdigest(), 16)
    return choices[digest % len(choices)]


def collect(taken, units):
    """Every mutable line of the units, split by class."""
    pools = {"control": [], "data": []}
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            relative = path.relative_to(ROOT).as_posix()
            for number, raw in candidate_lines(path):
                if (relative, number) in taken:
                    continue
                key = f"{relative}:{number}"
                picked = mutate(raw, key)
                if picked is None:
                    continue
                pools[classify(unit, raw)].append((unit, relative, number, raw, picked[1]))
    return pools


def shuffle_pick(pool, count):
    """Draw count entries with shuf and a fixed random source."""
    keys = "\n".join(f"{entry[1]}:{entry[2]}" for entry in pool) + "\n"
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes zermatt)"],
        input=keys,
        capture_output=True,
        text=True,
        check=True,
    )
    index = {f"{entry[1]}:{entry[2]}": entry for entry in pool}
    return [index[key] for key in result.stdout.split()]


def read_table(path):
    rows = []
    for line in path.read_text().split("\n"):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def escape(text):
    return text.replace("\\", "\\\\").replace("\t", "\\t")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=TABLE)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument(
        "--units",
        nargs="+",
        choices=UNITS,
        default=UNITS,
        help="draw only from these units (for a unit built after the first draw)",
    )
    args = parser.parse_args()

    # refuse to redraw a committed table
    rows = []
    if args.out.exists():
        if not args.append:
            sys.exit(f"draw: {args.out} exists, later draws only add rows (use --append)")
        rows = read_table(args.out)
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1

    # collect and draw
    pools = collect(taken, args.units)
    print(
        f"draw: {len(pools['control'])} control and {len(pools['data'])} data lines",
        flush=True,
    )
    drawn = []
    for kind, count in (("control", args.control), ("data", args.data)):
        if count > len(pools[kind]):
            sys.exit(f"draw: only {len(pools[kind])} {kind} lines for {count}")
        for entry in shuffle_pick(pools[kind], count):
            drawn.append((kind, entry))

    # write the table, old rows first
    args.out.parent.mkdir(parents=True, exist_ok=True)
    new_file = not args.out.exists()
    with open(args.out, "a") as table:
        if new_file:
            table.write(HEADER + "\n")
            table.write("\t".join(COLUMNS) + "\n")
        for kind, (unit, relative, number, old, new) in drawn:
            test = FILE_TESTS.get(relative, TESTS.get(unit, TOP_TEST))
            fields = [f"{next_id:02d}", unit, relative, str(number), kind]
            fields += [escape(old.strip()), escape(new.strip()), test]
            table.write("\t".join(fields) + "\n")
            print(f"draw: {next_id:02d} {kind:7s} {relative}:{number}", flush=True)
            next_id += 1
    print(f"draw: {len(drawn)} rows added to {args.out}")


if __name__ == "__main__":
    main()
