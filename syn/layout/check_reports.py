#!/usr/bin/env python3
"""Fail a layout run whose reports show an unmet or missing result."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing {path}")
        return None
    return path.read_text(errors="replace")


def sections(text):
    """Lines of the slack report under each '== NAME' header."""
    found = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"== (.+)$", line)
        if header:
            name = header.group(1).strip()
            found[name] = []
        elif name is not None and line.strip():
            found[name].append(line.strip())
    return found


def corner_slacks(found, problems):
    """Worst slack of every path group, by (corner, check)."""
    slacks = {}
    for corner in CORNERS:
        for check in CHECKS:
            lines = found.get(f"{corner} {check}")
            if lines is None:
                continue
            groups = slacks.setdefault((corner, check), {})
            for line in lines:
                if line.startswith(("Group", "---")):
                    continue
                row = re.match(r"(\S+)\s+(-?[0-9.]+|INF|-INF)$", line)
                if row:
                    groups[row.group(1)] = float(row.group(2).replace("INF", "inf"))
                else:
                    problems.append(f"unparsed line in slack report: {line}")
    return slacks


def earliest_latency(found, problems):
    """Earliest rising clock arrival at a register pin at BC, from report_clock_latency."""
    lines = found.get("BC latency")
    if lines is None:
        problems.append("no BC clock latency in the slack report")
        return None
    values = []
    edge = None
    for line in lines:
        if re.match(r"(rise|fall) -> (rise|fall)$", line):
            edge = line
            continue
        row = re.match(rf"({NUMBER})\s+({NUMBER})\s+latency$", line)
        if row and edge == "rise -> rise":
            values.append(float(row.group(1)))
    if len(values) != 1:
        problems.append(f"cannot read the BC rise latency of clk from: {' | '.join(lines)}")
        return None
    return values[0]


def input_credit(sdc_text, problems):
    """Largest minimum input delay of the constraints that the layout was timed with."""
    delays = []
    for line in sdc_text.splitlines():
        if line.startswith("set_input_delay") and re.search(r"\s-min\b", line):
            value = re.match(rf"set_input_delay\s+({NUMBER})\s", line)
            if not value:
                problems.append(f"unparsed minimum input delay: {line[:120]}")
                continue
            delays.append(float(value.group(1)))
    if not delays:
        problems.append("no minimum input delay in the final constraints")
        return None
    return max(delays)


def block_inputs(unit, problems):
    """Inputs of the unit that are inputs of the block, from the map in the layout constraints."""
    sdc = Path(__file__).resolve().parent / "hsk_layout.sdc"
    text = read(sdc, problems)
    if text is None:
        return None
    body = re.search(r"^set block_inputs \{\n(.*?)^\}", text, re.M | re.S)
    rows = dict(re.findall(r"^\s*(\w+)\s+\{([^}]*)\}", body.group(1), re.M)) if body else {}
    if unit not in rows:
        problems.append(f"{unit} is not in the block input map of {sdc}")
        return None
    return set(rows[unit].split())


def minimum_delays(sdc_text):
    """Minimum input delay of each input port name of the final constraints, bit by bit."""
    delays = {}
    for line in sdc_text.splitlines():
        if line.startswith("set_input_delay") and re.search(r"\s-min\b", line):
            row = re.match(rf"set_input_delay\s+({NUMBER})\s.*\[get_ports \{{([^}}]+)\}}\]", line)
            if row:
                delays.setdefault(row.group(2), []).append(float(row.group(1)))
    return delays


def check_port_delays(sdc_text, unit, credit, table, problems):
    """Block inputs, rst_ni among them, at 0 ps and every other input at the credit."""
    names = block_inputs(unit, problems)
    if names is None:
        return
    delays = minimum_delays(sdc_text)
    at_zero = 0
    credited = 0
    seen = set()
    for port, values in sorted(delays.items()):
        name = port.split("[")[0]
        if name in names:
            seen.add(name)
            at_zero += 1
            if any(value != 0 for value in values):
                problems.append(f"block input {port} has a minimum input delay of {max(values)} ps")
        else:
            credited += 1
            if credit is None or any(value != credit for value in values):
                problems.append(f"unit input {port} has a minimum input delay of {min(values)} ps")
    for name in sorted(names - seen):
        problems.append(f"block input {name} has no minimum input delay")
    table.append(("block input bits at 0 ps", at_zero))
    table.append(("unit input bits with the credit", credited))


def unit_figures(work, unit, problems):
    """Slack report sections and the input credit of one unit layout."""
    reports = work / "reports/asap7" / unit / "base"
    results = work / "results/asap7" / unit / "base"
    text = read(reports / "6_corner_slack.rpt", problems)
    found = sections(text) if text is not None else None
    sdc = read(results / "6_final.sdc", problems)
    credit = input_credit(sdc, problems) if sdc is not None else None
    return found, credit, sdc


def check_unit(work, unit):
    logs = work / "logs/asap7" / unit / "base"
    results = work / "results/asap7" / unit / "base"
    problems = []
    table = []
    found, credit, sdc = unit_figures(work, unit, problems)
    if sdc is not None:
        check_port_delays(sdc, unit, credit, table, problems)

    # Timing per corner
    if found is not None:
        slacks = corner_slacks(found, problems)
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
        routed = [name.split()[1] for name in found if re.match(r"routed [01]$", name)]
        if len(routed) != 1:
            problems.append("routing state missing from slack report")
        else:
            table.append(("every net routed", routed[0] == "1"))
            if routed[0] != "1":
                problems.append("unrouted nets")

        # The unit's own tree bounds the block's from below, so a credit above it is never safe
        latency = earliest_latency(found, problems)
        if latency is not None:
            table.append(("earliest clock latency at BC (ps)", latency))
        if credit is not None:
            table.append(("minimum input delay credit (ps)", credit))
        if latency is not None and credit is not None and credit > latency:
            problems.append(f"input credit {credit} ps exceeds the earliest BC clock latency {latency} ps")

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
    drc = work / "reports/asap7" / unit / "base" / "5_route_drc.rpt"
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


def check_credit(pnr_dir, units):
    """The input credit against the earliest BC latency over every unit layout."""
    problems = [] if units else ["no unit named"]
    credits = []
    latencies = []
    for unit in units:
        work = pnr_dir / unit
        own = []
        found, credit, _ = unit_figures(work, unit, own)
        latency = earliest_latency(found, own) if found is not None else None
        commit = work / "commit"
        tree = commit.read_text().strip() if commit.is_file() else "unknown tree"
        print(f"{unit:14} credit {credit} ps, earliest BC latency {latency} ps ({tree})")
        problems += [f"{unit}: {problem}" for problem in own]
        if credit is not None:
            credits.append(credit)
        if latency is not None:
            latencies.append((latency, unit))
    if credits and latencies:
        credit = max(credits)
        latency, unit = min(latencies)
        print(f"{'block':14} credit {credit} ps, earliest BC latency {latency} ps in {unit}")
        if credit > latency:
            problems.append(f"input credit {credit} ps exceeds the earliest BC latency {latency} ps of {unit}")
    for problem in problems:
        print(f"{'block':14} FAIL {problem}")
    print(f"{'block':14} input credit {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--credit":
        return check_credit(Path(sys.argv[2]), sys.argv[3:])
    if len(sys.argv) != 3:
        print("usage: check_reports.py WORK_DIR UNIT | --credit PNR_DIR UNIT...")
        return 1
    return check_unit(Path(sys.argv[1]), sys.argv[2])


if __name__ == "__main__":
    sys.exit(main())
