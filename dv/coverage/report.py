#!/usr/bin/env python3
"""Line, branch and cover-property coverage of the RTL."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"


def read_exclusions(path):
    """Rows of path[:first-last] and a reason; a row without a reason is an error."""
    rows = []
    for number, line in enumerate(path.read_text().split("\n"), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"coverage: {path.name}:{number} has no reason")
        where = parts[0]
        if ":" in where:
            name, span = where.split(":")
            first, last = (int(x) for x in span.split("-"))
        else:
            name, first, last = where, 1, 10**9
        rows.append((name, first, last))
    return rows


def excluded(rows, name, line):
    for prefix, first, last in rows:
        if (name == prefix or name.startswith(prefix.rstrip("/") + "/")) and first <= line <= last:
            return True
    return False


def parse_info(path):
    """Hit counts per (file, line) and per (file, line, block, branch)."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    current = None
    for raw in path.read_text().split("\n"):
        if raw.startswith("SF:"):
            current = raw[3:]
        elif raw.startswith("DA:"):
            number, count = raw[3:].split(",")[:2]
            key = (current, int(number))
            lines[key] = max(lines[key], int(count))
        elif raw.startswith("BRDA:"):
            number, block, branch, count = raw[5:].split(",")
            key = (current, int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[key] = max(branches[key], hits)
        elif raw and not raw.startswith(("TN:", "end_of_record", "LF:", "LH:", "BRF:", "BRH:", "FN", "FNDA")):
            sys.exit(f"coverage: unparsed line in {path}: {raw[:80]}")
    return lines, branches


COVER_POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_cover_points(files):
    """Hit counts of the cover properties, by file and line."""
    points = defaultdict(int)
    for path in files:
        for raw in path.read_text(errors="replace").split("\n"):
            match = COVER_POINT.match(raw)
            if not match:
                continue
            fields = dict(
                item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item
            )
            if not fields.get("page", "").startswith("v_user"):
                continue
            key = (fields.get("f", "?"), int(fields.get("l", "0")))
            points[key] = max(points[key], int(match.group(2)))
    return points


def relative(name):
    try:
        return Path(name).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "sim")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument(
        "--known-below",
        action="store_true",
        help="report a figure below the target without failing (a listed known issue)",
    )
    args = parser.parse_args()

    # gather the runs
    files = sorted(args.build.rglob("coverage.dat"))
    if not files:
        print(f"coverage: no coverage.dat under {args.build}; run ZM_COVERAGE=1 make test first")
        return 1
    print(f"coverage: merging {len(files)} runs", flush=True)
    args.out.mkdir(parents=True, exist_ok=True)
    info = args.out / "merged.info"
    subprocess.run(
        ["verilator_coverage", "--write-info", str(info)] + [str(f) for f in files],
        check=True,
    )
    lines, branches = parse_info(info)
    points = parse_cover_points(files)
    rows = read_exclusions(EXCLUSIONS)

    # count the product RTL only, lines in slots 0 and 1, branches in 2 and 3
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    counted = [((name, number), 0, "line", count) for (name, number), count in sorted(lines.items())]
    counted += [
        ((name, number), 2, f"branch {block}/{branch}", count)
        for (name, number, block, branch), count in sorted(branches.items())
    ]
    for (name, number), slot, label, count in counted:
        path = relative(name)
        if path is None or not path.startswith("rtl/") or not path.endswith(".v"):
            continue
        if excluded(rows, path, number):
            continue
        entry = totals[unit_of(path)]
        entry[slot] += 1
        entry[slot + 1] += count > 0
        if count == 0:
            missed.append(f"{path}:{number} {label}")
    if not totals:
        print("coverage: no RTL line in the merged data")
        return 1

    # report per unit
    print(f"{'unit':10s} {'lines':>15s} {'branches':>15s}")
    all_lines = [0, 0]
    all_branches = [0, 0]
    for unit in sorted(totals):
        lines_total, lines_hit, branch_total, branch_hit = totals[unit]
        all_lines[0] += lines_total
        all_lines[1] += lines_hit
        all_branches[0] += branch_total
        all_branches[1] += branch_hit
        line_pct = 100.0 * lines_hit / max(lines_total, 1)
        branch_pct = 100.0 * branch_hit / max(branch_total, 1)
        print(f"{unit:10s} {lines_hit:6d}/{lines_total:<6d}{line_pct:3.0f}% {branch_hit:6d}/{branch_total:<6d}{branch_pct:3.0f}%")
    line_pct = 100.0 * all_lines[1] / all_lines[0]
    branch_pct = 100.0 * all_branches[1] / max(all_branches[0], 1)
    print(f"coverage: lines {all_lines[1]}/{all_lines[0]} {line_pct:.1f}%, branches {all_branches[1]}/{all_branches[0]} {branch_pct:.1f}%")

    # report the cover properties
    hit_points = sum(1 for count in points.values() if count > 0)
    print(f"coverage: cover properties {hit_points}/{len(points)} hit")
    for (name, number), count in sorted(points.items()):
        if count == 0:
            missed.append(f"{relative(name) or name}:{number} cover property")
            print(f"coverage: cover property not hit: {relative(name) or name}:{number}")
    (args.out / "missed.txt").write_text("\n".join(missed) + "\n")
    print(f"coverage: {len(missed)} points not hit, listed in {args.out / 'missed.txt'}")

    # compare with the target
    below = line_pct < args.target or branch_pct < args.target or hit_points < len(points)
    if not below:
        print(f"coverage: target of {args.target:.0f}% met")
        return 0
    if args.known_below:
        print(f"coverage: below the {args.target:.0f}% target, a listed known issue")
        return 0
    print(f"coverage: below the {args.target:.0f}% target")
    return 1


if __name__ == "__main__":
    sys.exit(main())
