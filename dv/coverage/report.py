#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit, from merged Verilator coverage data."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

# every point that is not a plain statement block is an arm of an if, case or ?:
BLOCK_KINDS = {"block"}


def read_points(path):
    """Sums the counts of each source point over modules and parameter sets."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        if fields.get("t") not in ("line", "branch"):
            continue
        key = (
            fields.get("f", ""),
            int(fields.get("l", "0")),
            fields.get("n", ""),
            fields["t"],
            fields.get("o", ""),
            fields.get("S", ""),
        )
        points[key] += int(match.group(2))
    return points


def read_cover_points(path):
    """Hits of each covergroup bin, as group.point.bin, summed over instances."""
    hits = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(path).read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") == "covergroup":
            hits[fields.get("h", "")] += int(match.group(2))
    return hits


def read_plan(path):
    """The test plan's cover points: name | what it shows."""
    plan = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 2 or not all(fields):
            sys.exit(f"{path}:{number}: expected 'name | description'")
        plan.append(fields)
    return plan


def span_lines(span, anchor):
    lines = set()
    for part in span.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines or {anchor}


def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"{path}:{number}: expected 'files | selector | reason'")
        rules.append({"files": fields[0], "selector": fields[1], "reason": fields[2], "hits": 0})
    return rules


def ifndef_regions(text, macro):
    """Lines inside `ifndef MACRO, up to its `else or `endif, nesting allowed."""
    inside = set()
    depth = 0
    active = False
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if re.match(r"`if(n?def)\b", stripped):
            if active:
                depth += 1
            elif re.match(rf"`ifndef\s+{macro}\b", stripped):
                active = True
                depth = 0
        elif active and stripped.startswith("`endif"):
            if depth == 0:
                active = False
            else:
                depth -= 1
        elif active and depth == 0 and re.match(r"`(else|elsif)\b", stripped):
            active = False
        if active:
            inside.add(number)
    return inside


def function_lines(text, name):
    """Lines of the function NAME, from its header to endfunction."""
    inside = set()
    active = False
    for number, line in enumerate(text.splitlines(), 1):
        if not active and re.search(rf"\bfunction\b.*\b{name}\s*\(", line):
            active = True
        if active:
            inside.add(number)
            if re.match(r"\s*endfunction\b", line):
                active = False
    return inside


def excluded_lines(root, files, rules):
    """Maps each file to {line: rule index}, for all points and for else arms alone."""
    result = {}
    else_result = {}
    for name in files:
        path = root / name
        text = path.read_text(errors="replace") if path.is_file() else ""
        lines = text.splitlines()
        marks = {}
        else_marks = {}
        for index, rule in enumerate(rules):
            if not fnmatch.fnmatch(name, rule["files"]):
                continue
            kind, _, argument = rule["selector"].partition(" ")
            argument = argument.strip()
            chosen = set()
            if kind == "ifndef":
                chosen = ifndef_regions(text, argument)
            elif kind == "function":
                chosen = function_lines(text, argument)
            elif kind in ("match", "else"):
                regex = re.compile(argument)
                chosen = {n for n, line in enumerate(lines, 1) if regex.search(line)}
            elif kind == "lines":
                first, _, last = argument.partition("-")
                chosen = set(range(int(first), int(last or first) + 1))
            else:
                sys.exit(f"unknown exclusion selector '{rule['selector']}'")
            for number in chosen:
                (else_marks if kind == "else" else marks).setdefault(number, index)
        result[name] = marks
        else_result[name] = else_marks
    return result, else_result


def unit_map(root):
    """Unit of each RTL file, from the unit file lists; files shared by all go to 'common'."""
    units = {}
    for file_list in sorted((root / "rtl").glob("*.f")):
        unit = file_list.stem
        if unit == "hsk":
            continue
        for line in file_list.read_text().splitlines():
            line = line.strip()
            if line.endswith(".sv"):
                units.setdefault(line, unit)
    for line in (root / "rtl/hsk.f").read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv"):
            units[line] = "top" if Path(line).stem == "hsk_top" else "common"
    return units


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number <= spans[-1][1] + 3:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return spans


def read_known(path):
    """Cover points known to be missed: 'name | reason' a line."""
    known = {}
    if not path.is_file():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name, sep, reason = line.partition("|")
        if not sep or not reason.strip():
            sys.exit(f"{path}:{number}: expected 'name | reason'")
        known[name.strip()] = reason.strip()
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("-x", "--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("-o", "--out", default="build/coverage/report.txt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("-p", "--plan", default="dv/coverage/cover_points.txt")
    parser.add_argument("--group", default="cg_plan")
    parser.add_argument("-k", "--known", default="dv/coverage/known_misses.txt")
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[2]
    if not Path(args.data).is_file():
        print(f"no coverage data in {args.data}")
        return 1
    points = read_points(args.data)
    rules = read_exclusions(root / args.exclusions)
    units = unit_map(root)

    files = sorted({key[0] for key in points if key[0].startswith("rtl/")})
    marks, else_marks = excluded_lines(root, files, rules)

    # line coverage: a source line is hit when any point spanning it was hit
    line_hits = defaultdict(int)
    branch_hits = {}
    for (name, anchor, column, kind, label, span), count in points.items():
        if name not in marks:
            continue
        for number in span_lines(span, anchor):
            if number in marks[name]:
                rules[marks[name][number]]["hits"] += 1
                continue
            line_hits[(name, number)] = max(line_hits[(name, number)], count)
        if kind == "branch" or label not in BLOCK_KINDS:
            if anchor in marks[name]:
                rules[marks[name][anchor]]["hits"] += 1
                continue
            if label == "else" and anchor in else_marks[name]:
                rules[else_marks[name][anchor]]["hits"] += 1
                continue
            branch_hits[(name, anchor, column, kind, label)] = count

    stats = defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = defaultdict(set)
    missed_branches = defaultdict(list)
    for (name, number), count in line_hits.items():
        stats[name][1] += 1
        if count:
            stats[name][0] += 1
        else:
            missed_lines[name].add(number)
    for (name, anchor, _column, _kind, label), count in branch_hits.items():
        stats[name][3] += 1
        if count:
            stats[name][2] += 1
        else:
            missed_branches[name].append((anchor, label))

    by_unit = defaultdict(lambda: [0, 0, 0, 0])
    for name, values in stats.items():
        unit = units.get(name, "other")
        for i in range(4):
            by_unit[unit][i] += values[i]
    total = [sum(values[i] for values in by_unit.values()) for i in range(4)]

    out = []
    out.append(f"{'unit':12} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    for unit in sorted(by_unit):
        lh, lt, bh, bt = by_unit[unit]
        out.append(
            f"{unit:12} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}% {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}%"
        )
    lh, lt, bh, bt = total
    out.append(
        f"{'total':12} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}% {bh:>7}/{bt:<7} {percent(bh, bt):6.1f}%"
    )
    out.append("")
    out.append("per file")
    for name in sorted(stats, key=lambda n: (units.get(n, "other"), n)):
        lh, lt, bh, bt = stats[name]
        out.append(
            f"  {name:36} lines {percent(lh, lt):6.1f}% ({lt - lh} missed)"
            f"  branches {percent(bh, bt):6.1f}% ({bt - bh} missed)"
        )
    out.append("")
    out.append("exclusions")
    for rule in rules:
        out.append(f"  {rule['hits']:6} removed  {rule['files']} | {rule['selector']}")
    out.append("")
    out.append("uncovered lines (ranges within three lines merged) and branch arms")
    for name in sorted(set(missed_lines) | set(missed_branches)):
        spans = ranges(missed_lines[name])
        text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)
        out.append(f"  {name}: lines {text or '-'}")
        arms = ", ".join(f"{anchor} {label}" for anchor, label in sorted(missed_branches[name]))
        out.append(f"  {' ' * len(name)}  arms {arms or '-'}")

    # cover points of the test plan, each in the data and hit at least once
    plan = read_plan(root / args.plan)
    cover_hits = read_cover_points(args.data)
    planned = {f"{args.group}.{name}.hit" for name, _ in plan}
    known = read_known(root / args.known)
    cover_lines = []
    cover_failed = 0
    known_missed = 0
    for name, what in plan:
        key = f"{args.group}.{name}.hit"
        if key not in cover_hits:
            verdict = "NOT BUILT"
        elif cover_hits[key] == 0:
            verdict = "MISSED"
        else:
            verdict = "hit"
        if verdict == "MISSED" and name in known:
            verdict = "KNOWN"
            known_missed += 1
        cover_failed += verdict not in ("hit", "KNOWN")
        count = cover_hits.get(key, 0)
        cover_lines.append(f"  {verdict:9} {count:>9}  {name:28} {what}")
    for key in sorted(set(cover_hits) - planned):
        if key.startswith(args.group + "."):
            cover_lines.append(f"  {'UNPLANNED':9} {cover_hits[key]:>9}  {key}")
            cover_failed += 1
    out.append("")
    hit_count = sum(line.lstrip().startswith("hit") for line in cover_lines)
    out.append(f"cover points ({hit_count} of {len(plan)} hit)")
    out.extend(cover_lines)

    report = "\n".join(out) + "\n"
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(report)
    print("\n".join(out[: len(by_unit) + 2]))
    print("\n".join(line for line in cover_lines if not line.lstrip().startswith("hit")))
    print(f"full report in {args.out}")

    status = 0
    for rule in rules:
        if rule["hits"] == 0:
            print(f"exclusion matches no coverage point: {rule['files']} | {rule['selector']}")
    lh, lt, bh, bt = total
    if percent(lh, lt) < args.target or percent(bh, bt) < args.target:
        print(f"coverage below {args.target:.0f}%")
        status = 1
    print(f"cover points: {hit_count} of {len(plan)} hit")
    if known_missed:
        print(f"cover points: {known_missed} missed and listed in {args.known} with a reason")
    if cover_failed:
        print(f"cover points: {cover_failed} missed, not built or not in the plan")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
