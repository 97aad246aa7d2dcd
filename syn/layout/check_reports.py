#!/usr/bin/env python3
"""Fail a layout run whose reports show an unmet or missing result."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing {path}")
        return None
    return path.read_text(errors="replace")


def corner_slacks(text, problems):
    """Worst slack of every path group, by (corner, check)."""
    slacks = {}
    section = None
    for line in text.splitlines():
        header = re.match(r"== (\S+) (\S+)$", line)
        if header:
            section = header.groups()
            slacks[section] = {}
            continue
        row = re.match(r"(\S+)\s+(-?[0-9.]+|INF|-INF)$", line.strip())
        if section and row and row.group(1) != "Group":
            slacks[section][row.group(1)] = float(row.group(2).replace("INF", "inf"))
        elif section and line.strip() and not line.startswith(("Group", "---")):
            problems.append(f"unparsed line in slack report: {line.strip()}")
    return slacks


def main():
    work, unit = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    results = work / "results/asap7" / unit / "base"
    problems = []
    table = []

    # Timing per corner
    text = read(reports / "6_corner_slack.rpt", problems)
    if text is not None:
        slacks = corner_slacks(text, problems)
        for corner in CORNERS:
            for check in CHECKS:
                groups = slacks.get((corner, check))
                if not groups or "clk" not in groups:
                    problems.append(f"no {check} slack of clk at {corner}")
                    continue
                for group, slack in sorted(groups.items()):
                    table.append((f"{check} slack at {corner}, {group} (ps)", slack))
                    if slack < 0:
                        problems.append(f"negative {check} slack at {corner} in {group}: {slack}")
        routed = re.search(r"^== routed (\d)", text, re.MULTILINE)
        if not routed:
            problems.append("routing state missing from slack report")
        else:
            table.append(("every net routed", routed.group(1) == "1"))
            if routed.group(1) != "1":
                problems.append("unrouted nets")

    # Router DRC
    text = read(logs / "5_2_route.log", problems)
    if text is not None:
        counts = re.findall(r"Number of violations\s*=\s*(\d+)", text)
        if not counts:
            problems.append("no violation count in the detailed route log")
        else:
            table.append(("router DRC violations", int(counts[-1])))
            if int(counts[-1]) != 0:
                problems.append(f"{counts[-1]} router DRC violations")
    drc = reports / "5_route_drc.rpt"
    if drc.is_file() and drc.stat().st_size > 0:
        problems.append(f"router DRC report is not empty: {drc}")

    # Final database and GDS
    for name in ("6_final.v", "6_final.gds"):
        if not (results / name).is_file():
            problems.append(f"missing {results / name}")

    for name, value in table:
        print(f"{unit:14} {name:44} {value}")
    for problem in problems:
        print(f"{unit:14} FAIL {problem}")
    print(f"{unit:14} {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
