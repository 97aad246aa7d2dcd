#!/usr/bin/env python3
"""Chooses the tests of the coverage run from a run of every test (make coverage-all)."""

import argparse
import sys
from pathlib import Path

from report import read_cover_points, read_points
from run import find_benches


def test_points(path, group):
    """The line and branch points of rtl/ and the plan's cover bins that one test hit."""
    hit = {key for key, count in read_points(path).items() if count and key[0].startswith("rtl/")}
    hit |= {key for key, count in read_cover_points(path).items() if count and key.startswith(group)}
    return hit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="output folders of runs of every test")
    parser.add_argument("-o", "--out", default="dv/coverage/tests.list")
    parser.add_argument("--group", default="cg_plan.")
    args = parser.parse_args()

    cpu = {}
    verdict = {}
    variant = {}
    build_cpu = {}
    points = {}
    for run in map(Path, args.runs):
        for line in (run / "tests.txt").read_text().splitlines():
            fields = line.split("\t")
            if len(fields) >= 5 and fields[0] != "NOT RUN":
                cpu[(fields[1], fields[2])] = float(fields[4])
                verdict[(fields[1], fields[2])] = fields[0]
        for log in (run / "logs").glob("*.log"):
            if log.name.startswith(("build_", "make_")):
                continue
            bench, _, name = log.stem.partition(".")
            first = log.read_text(errors="replace").split("\n", 1)[0].split()
            variant[(bench, name)] = Path(first[0]).parent.name if first else bench
        for cost in (run / "logs").glob("build_*.cpu"):
            build_cpu[cost.stem[len("build_"):]] = float(cost.read_text())
        for data in sorted((run / "data").glob("*.dat")):
            bench, _, name = data.stem.partition(".")
            points[(bench, name)] = test_points(data, args.group)
    union = set().union(*points.values())

    # A test that failed in the coverage build stops before it writes its data, so it adds
    # nothing there until it passes. A test that was not run stays in the list.
    root = Path(__file__).resolve().parents[2]
    listed = [(t.bench.name, t.name) for b in find_benches(root) for t in b.tests]
    failed = [test for test in listed if test not in points and verdict.get(test, "PASS") != "PASS"]
    unmeasured = [test for test in listed if test not in points and test not in failed]

    # Greedy cover: take the test with the most new points per CPU second, where a test that
    # needs a build of its own also pays for that build, until no test adds a point.
    chosen = []
    covered = set()
    built = set()
    while True:
        best = None
        for test, hit in points.items():
            if test in chosen:
                continue
            new = len(hit - covered)
            if not new:
                continue
            cost = cpu.get(test, 1.0) + (0 if variant.get(test) in built
                                          else build_cpu.get(variant.get(test), 0.0))
            if best is None or new / max(cost, 1.0) > best[0]:
                best = (new / max(cost, 1.0), test, new)
        if best is None:
            break
        _, test, new = best
        chosen.append(test)
        covered |= points[test]
        built.add(variant.get(test))

    # drop a test whose points the others hit anyway, the dearest first
    for test in sorted(chosen, key=lambda t: -cpu.get(t, 0)):
        rest = set().union(*(points[t] for t in chosen if t != test))
        if points[test] <= rest:
            chosen.remove(test)

    only = {}
    for test in chosen:
        rest = set().union(*(points[t] for t in chosen if t != test))
        only[test] = len(points[test] - rest)
    total_cpu = sum(cpu.get(t, 0) for t in chosen)
    all_cpu = sum(cpu.get(t, 0) for t in points)
    lines = [
        "# Tests of make coverage: bench, test, and the points that only this test hits among those",
        "# chosen, with its CPU seconds in the coverage build. Written by dv/coverage/choose.py from",
        f"# per-test data of {len(args.runs)} run(s) of dv/coverage/run.py that together ran every test",
        "# (see the coverage document, Choosing the tests).",
        f"# {len(chosen)} of {len(points)} measured tests chosen, {total_cpu:.0f} of {all_cpu:.0f}"
        f" CPU seconds of runs, {len(union)} points; {len(unmeasured)} tests without data kept,"
        f" {len(failed)} failed.",
    ]
    for test in sorted(chosen):
        lines.append(f"{test[0]} {test[1]}  # {only[test]} only here, {cpu.get(test, 0):.0f} s")
    for test in unmeasured:
        lines.append(f"{test[0]} {test[1]}  # no data")
    for test in sorted(set(points) - set(chosen)):
        lines.append(f"!{test[0]} {test[1]}  # the chosen tests hit all its points")
    for test in sorted(failed):
        lines.append(f"!{test[0]} {test[1]}  # failed in the coverage build, so no data")
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
