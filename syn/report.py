#!/usr/bin/env python3
"""Cells, area and worst slack per unit from the runs under build/syn."""

import json
import re
import sys
from pathlib import Path

CLOCK_PS = 2500.0

# A repeated module smaller than this (a butterfly, an interpolator lane)
# is timed inside its parent, so that OpenSTA is not started once for each
# of hundreds of small modules
REPEATED_MIN = 20000


def area(path):
    """Cells, area and register area of one top, submodules included."""
    design = json.loads(path.read_text())["design"]
    cells = int(design["num_cells"]["count"])
    total = float(design["num_cells"]["area"])
    registers = float(design.get("sequential_area", {}).get("area", 0.0))
    return cells, total, registers


def endpoints(path):
    """Slack of every timed endpoint, in ps."""
    slacks = []
    for line in path.read_text().split("\n"):
        match = re.search(r"\s(-?[0-9.]+)\s+\((MET|VIOLATED)\)\s*$", line)
        if match:
            slacks.append(float(match.group(1)))
    if not slacks:
        raise ValueError(f"no endpoint in {path}")
    return slacks


def instances(path, top):
    """Instance count of every module under top, with its own cells and area."""
    modules = json.loads(path.read_text())["modules"]
    counts = {top: 1}
    order = [top]
    for name in order:
        below = modules["\\" + name].get("num_submodules_by_type", {})
        for child, entry in below.items():
            if child not in counts:
                order.append(child)
                counts[child] = 0
            counts[child] += counts[name] * int(entry["count"])
    return [(name, counts[name], int(modules["\\" + name]["num_cells"]["local_count"]),
             float(modules["\\" + name]["num_cells"]["local_area"])) for name in order]


def parts(path, top, limit):
    """Modules timed as parts of their own: every module with more than one
    instance and more than REPEATED_MIN cells, then the largest submodule of
    any part still over the limit."""
    modules = json.loads(path.read_text())["modules"]
    counts = {name: count for name, count, *_ in instances(path, top)}
    cut = []

    def children(name):
        return {child: int(entry["count"]) for child, entry in
                modules["\\" + name].get("num_submodules_by_type", {}).items()}

    def size(name):
        own = int(modules["\\" + name]["num_cells"]["local_count"])
        return own + sum(number * size(child) for child, number in children(name).items()
                         if child not in cut)

    cut = [name for name in counts if counts[name] > 1 and size(name) > REPEATED_MIN]

    queue = [top] + cut
    while queue:
        part = queue.pop(0)
        while size(part) > limit:
            inside = [(number * size(child), child) for child, number in children(part).items()
                      if child not in cut]
            if not inside:
                break
            largest = max(inside)[1]
            cut.append(largest)
            queue.append(largest)
    # A part left with no cells of its own has nothing to time
    return [name for name in cut if size(name) > 0]


def timing(unit):
    """Endpoint slacks and failing paths of a unit, timed whole or in parts."""
    if not (unit / "parts.txt").is_file():
        return endpoints(unit / "endpoints.txt"), failing(unit / "failing.txt"), {}
    slacks, paths, worst = [], [], {}
    for name in (unit / "parts.txt").read_text().split():
        folder = unit / "sta" / name
        module_slacks = endpoints(folder / "endpoints.txt")
        slacks += module_slacks
        worst[folder.name] = (min(module_slacks), sum(1 for slack in module_slacks if slack < 0))
        paths += [(f"{folder.name}: {start}", end, slack)
                  for start, end, slack in failing(folder / "failing.txt")]
    return slacks, paths, worst


def failing(path):
    """Start, end and slack of each reported failing path."""
    paths, start, end = [], None, None
    for line in path.read_text().split("\n"):
        if line.startswith("Startpoint:"):
            start = line.split()[1]
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        elif "slack (VIOLATED)" in line:
            paths.append((start, end, float(line.split()[0])))
    return paths


def main():
    # Name the modules that a unit timed in parts times on their own
    if len(sys.argv) == 5 and sys.argv[1] == "--parts":
        print(" ".join(parts(Path(sys.argv[2]), sys.argv[3], int(sys.argv[4]))))
        return
    # Count the cells of one top
    if len(sys.argv) == 3 and sys.argv[1] == "--cells":
        print(area(Path(sys.argv[2]))[0])
        return
    # Read the builds and units that the run was asked for, every one of
    # which must have a result
    if len(sys.argv) != 4:
        sys.exit("usage: report.py <folder> <builds> <units>")
    root = Path(sys.argv[1])
    builds, units = sys.argv[2].split(), sys.argv[3].split()
    lines, problems, failing_units = [], [], []
    for build in builds:
        folder = root / build
        lines.append(f"== {build}")
        lines.append(f"{'unit':12s} {'cells':>9s} {'area um2':>10s} {'reg um2':>9s} "
                     f"{'WNS ps':>8s} {'failing':>8s} {'endpoints':>9s}")
        rows, details = [], []
        for unit in [folder / name for name in sorted(units)]:
            try:
                cells, total, registers = area(unit / "area.json")
                slacks, paths, worst = timing(unit)
                modules = instances(unit / "area.json", unit.name) if worst else []
            except (OSError, ValueError, KeyError) as error:
                problems.append(f"{build} {unit.name}: {error}")
                continue
            bad = sum(1 for slack in slacks if slack < 0)
            if bad:
                failing_units.append(f"{build} {unit.name}: {bad} endpoints, worst {min(slacks):.0f} ps")
            rows.append((unit.name, cells, total, registers, min(slacks), bad, len(slacks)))
            details.append((unit.name, paths, worst, modules))
        for name, cells, total, registers, low, bad, count in rows:
            lines.append(f"{name:12s} {cells:9d} {total:10.1f} {registers:9.1f} "
                         f"{low:8.0f} {bad:8d} {count:9d}")
        if rows:
            lines.append(f"{'total':12s} {sum(r[1] for r in rows):9d} {sum(r[2] for r in rows):10.1f} "
                         f"{sum(r[3] for r in rows):9.1f}")
        for name, paths, worst, modules in details:
            # A unit timed in parts lists each part once (a module timed in
            # its parent is not listed), and its endpoints above are counted
            # once per part, not per instance
            for module, count, cells, total in modules:
                if module not in worst:
                    continue
                low, bad = worst[module]
                lines.append(f"  module {name} {module:28s} x{count:<4d} {cells:8d} cells "
                             f"{total:9.1f} um2 own, WNS {low:6.0f} ps, {bad} failing")
            for start, end, slack in paths:
                lines.append(f"  fail {name} {slack:7.0f} ps  {start} -> {end}")
        lines.append("")
    for problem in problems:
        lines.append(f"synth: missing or unreadable result: {problem}")
    for unit in failing_units:
        lines.append(f"synth: negative slack in {unit}")
    text = "\n".join(lines) + "\n"
    (root / "report.txt").write_text(text)
    print(text, end="")
    sys.exit(1 if problems or failing_units else 0)


if __name__ == "__main__":
    main()
