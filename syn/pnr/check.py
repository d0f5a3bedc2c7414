#!/usr/bin/env python3
"""Pass or fail one layout from the flow's route log and sign-off report."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def route_violations(log):
    """The router's last count of DRC violations."""
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ValueError(f"no violation count in {log}")
    return int(counts[-1])


def signoff(report):
    """Nets, unrouted nets, cells, area and slack per corner."""
    figures = {"corners": {}}
    for line in report.read_text().split("\n"):
        if not line.strip():
            continue
        words = line.split()
        if words[0] in ("nets", "unrouted") and len(words) == 2:
            figures[words[0]] = int(words[1])
        elif words[0] == "cells" and len(words) == 4 and words[2] == "area":
            figures["cells"] = int(words[1])
            figures["area"] = float(words[3])
        elif words[0] == "corner" and len(words) == 6 and words[2] == "setup" and words[4] == "hold":
            figures["corners"][words[1]] = (float(words[3]), float(words[5]))
        else:
            raise ValueError(f"unparsed line in {report}: {line}")
    for key in ("nets", "unrouted", "cells", "area"):
        if key not in figures:
            raise ValueError(f"no {key} in {report}")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            raise ValueError(f"no corner {corner} in {report}")
    return figures


def summary(root, designs):
    """Print the figures and verdict of every layout, and fail unless all passed."""
    failed = 0
    for design in designs:
        record = root / design / "verdict.txt"
        lines = record.read_text().split("\n")[:-1] if record.is_file() else []
        if not lines:
            lines = [f"pnr: {design} failed: no verdict"]
        print("\n".join(lines))
        failed += not lines[-1].endswith(" passed")
    print(f"pnr: {len(designs) - failed} of {len(designs)} layouts passed")
    sys.exit(1 if failed else 0)


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--summary":
        summary(Path(sys.argv[2]), sys.argv[3:])
    if len(sys.argv) != 3:
        sys.exit("usage: check.py <flow folder> <design> | --summary <folder> <design>...")
    folder, design = Path(sys.argv[1]), sys.argv[2]
    logs = folder / "logs" / "asap7" / design / "base"
    reports = folder / "reports" / "asap7" / design / "base"
    lines = []

    # Print each line and keep them all for the summary
    def say(line):
        print(line)
        lines.append(line)
        (folder / "verdict.txt").write_text("\n".join(lines) + "\n")

    try:
        violations = route_violations(logs / "5_2_route.log")
        figures = signoff(reports / "6_signoff.rpt")
    except (OSError, ValueError) as error:
        say(f"pnr: {design} failed: {error}")
        sys.exit(1)

    # Print the figures, then every miss
    say(f"pnr: {design} {figures['cells']} cells, {figures['area']:.1f} um2, "
        f"{figures['nets']} nets, {figures['unrouted']} unrouted, {violations} route DRC")
    misses = []
    if figures["unrouted"]:
        misses.append(f"{figures['unrouted']} nets unrouted")
    if violations:
        misses.append(f"{violations} route DRC violations")
    for corner in CORNERS:
        setup, hold = figures["corners"][corner]
        say(f"pnr: {design} {corner} setup {setup:.1f} ps, hold {hold:.1f} ps")
        if setup < 0:
            misses.append(f"{corner} setup slack {setup:.1f} ps")
        if hold < 0:
            misses.append(f"{corner} hold slack {hold:.1f} ps")
    if misses:
        say(f"pnr: {design} failed: {', '.join(misses)}")
        sys.exit(1)
    say(f"pnr: {design} passed")


if __name__ == "__main__":
    main()
