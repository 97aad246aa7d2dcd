#!/usr/bin/env python3
"""Chooses the tests of the coverage run from a run of every test (make coverage-all)."""

import argparse
import sys
from pathlib import Path

from report import read_cover_points, read_points


def test_points(path, group):
    """The line and branch points of rtl/ and the plan's cover bins that one test hit."""
    hit = {key for key, count in read_points(path).items() if count and key[0].startswith("rtl/")}
    hit |= {key for key, count in read_cover_points(path).items() if count and key.startswith(group)}
    return hit


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", help="output folder of the run of every test")
    parser.add_argument("-o", "--out", default="dv/coverage/tests.list")
    parser.add_argument("--group", default="cg_plan.")
    args = parser.parse_args()

    run = Path(args.run)
    cpu = {}
    variant = {}
    for line in (run / "tests.txt").read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 5:
            cpu[(fields[1], fields[2])] = float(fields[4])
    for log in (run / "logs").glob("*.log"):
        if log.name.startswith("build_"):
            continue
        bench, _, name = log.stem.partition(".")
        first = log.read_text(errors="replace").split("\n", 1)[0].split()
        variant[(bench, name)] = Path(first[0]).parent.name if first else bench
    build_cpu = {}
    for cost in (run / "logs").glob("build_*.cpu"):
        build_cpu[cost.stem[len("build_"):]] = float(cost.read_text())

    points = {}
    for data in sorted((run / "data").glob("*.dat")):
        bench, _, name = data.stem.partition(".")
        points[(bench, name)] = test_points(data, args.group)
    union = set().union(*points.values())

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
        "# Tests of make coverage: bench, test, then the points that only this test hits among",
        "# those chosen and its CPU seconds in the coverage build. Written by dv/coverage/choose.py",
        "# from make coverage-all, which runs every test once: a greedy cover that takes the test",
        "# with the most new line, branch and cover-plan points per CPU second (a test needing a",
        "# build of its own pays for it) until no test adds a point, then drops any test the others",
        "# cover. The chosen tests hit every point that the whole regression hits.",
        f"# {len(chosen)} of {len(points)} tests, {total_cpu:.0f} of {all_cpu:.0f} CPU seconds of"
        f" runs, {len(union)} points.",
    ]
    for test in sorted(chosen):
        lines.append(f"{test[0]} {test[1]}  # {only[test]} only here, {cpu.get(test, 0):.0f} s")
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
