"""The software header sw/zm_regs.h matches the register map in zm_regs.vh."""

import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
REGS_VH = ROOT / "rtl" / "include" / "zm_regs.vh"
PARAMS_VH = ROOT / "rtl" / "include" / "zm_params.vh"
HEADER = ROOT / "sw" / "zm_regs.h"


def verilog_value(expr, known):
    """Value of a localparam expression: a literal or a name."""
    expr = expr.strip()
    sized = re.fullmatch(r"(\d+)'([hdb])([0-9A-Fa-f_]+)", expr)
    if sized:
        return int(sized.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[sized.group(2)])
    if re.fullmatch(r"\d+", expr):
        return int(expr)
    if expr in known:
        return known[expr]
    raise ValueError(f"cannot evaluate {expr!r}")


def verilog_constants(path, pattern=r"ZM_\w+"):
    known = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(rf"\s*localparam ({pattern})\s*=\s*(.+);", line)
        if match:
            known[match.group(1)] = verilog_value(match.group(2), known)
    return known


def header_constants(path):
    known = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"#define (ZM_\w+) (0x[0-9A-Fa-f]+|\d+)u?", line.strip())
        if match:
            known[match.group(1)] = int(match.group(2), 0)
        elif line.startswith("#define ZM_") and "ZM_REGS_H" not in line:
            raise AssertionError(f"unparsed define: {line}")
    return known


def expected():
    constants = verilog_constants(REGS_VH)
    constants.update(verilog_constants(PARAMS_VH, r"ZM_(?:SEQ|CAUSE)_\w+"))
    return constants


def test_every_constant_in_header():
    want = expected()
    have = header_constants(HEADER)
    print(f"checking {len(want)} register map constants")
    missing = sorted(set(want) - set(have))
    assert not missing, f"missing from sw/zm_regs.h: {missing}"
    wrong = {name: (have[name], want[name]) for name in want if have[name] != want[name]}
    assert not wrong, f"header value differs (header, include): {wrong}"


def test_no_stale_constants():
    extra = sorted(set(header_constants(HEADER)) - set(expected()))
    assert not extra, f"in sw/zm_regs.h but not in the register map: {extra}"


def test_register_addresses_unique():
    # a block base names the address of the first register of its block
    regs = {name: value for name, value in verilog_constants(REGS_VH).items()
            if name.startswith("ZM_REG_") and not name.endswith("_BASE")}
    seen = {}
    for name, addr in regs.items():
        assert addr % 4 == 0, f"{name} at {addr:#x} is not word aligned"
        assert addr not in seen, f"{name} and {seen.get(addr)} share {addr:#x}"
        seen[addr] = name
    print(f"{len(regs)} register addresses are unique and aligned")
