#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

# test suites: list, file list, testbench top, design under test
SUITES = [
    ("dv/tests/tests.list", "dv/tb.f", "hsk_tb", "hsk_top"),
    ("dv/unit/target/tests.list", "dv/unit/target/tb_target.f", "tb_target", "hsk_target"),
    ("dv/unit/tx/tests.list", "dv/unit/tx/tb_tx.f", "tb_tx", "hsk_tx"),
    ("dv/unit/rx/tests.list", "dv/unit/rx/tb_rx.f", "tb_rx", "hsk_rx"),
    ("dv/unit/complete/tests.list", "dv/unit/complete/tb_complete.f", "tb_complete",
     "hsk_complete"),
]


def read_table(path):
    rows = []
    with open(path) as table:
        for line in table:
            if not line[:1].isdigit():
                continue
            fields = line.rstrip("\n").split("\t")
            keys = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
            rows.append(dict(zip(keys, fields)))
    return rows


def suite_of(root, test):
    for listing, files, top, dut in SUITES:
        path = os.path.join(root, listing)
        if os.path.exists(path):
            with open(path) as tests:
                if any(line.split()[:1] == [test] for line in tests):
                    return listing, files, top, dut
    return None


def prepare(root, work, row):
    """Copy the RTL and apply one row. Returns None or the reason it could not be applied."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.abspath(os.path.join(root, "dv")), os.path.join(work, "dv"))
    target = os.path.join(work, row["file"])
    with open(target) as source:
        lines = source.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as source:
        source.writelines(lines)
    return None


def run_row(root, build, timeout, row):
    work = os.path.join(build, "m%02d" % int(row["id"]))
    reason = prepare(root, work, row)
    if reason:
        return row, reason
    suite = suite_of(root, row["test"])
    if suite is None:
        return row, "no such test"
    listing, files, top, dut = suite

    # a mutant that does not compile is no kill
    check = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "--top-module", "hsk_top", "-f", "rtl/hsk.f"],
                           cwd=work, capture_output=True, text=True)
    if check.returncode != 0:
        return row, "build error"

    result = subprocess.run([os.path.join(root, "tools", "run_tests.sh"), "-j", "1",
                             "-C", work, "-o", os.path.join(work, "test"),
                             "-s", str(timeout), "-f", files, "-t", top, "-m", dut,
                             os.path.join(root, listing), row["test"]],
                            capture_output=True, text=True)
    verdict = result.stdout.split()[0] if result.stdout else "ERROR"
    if result.returncode == 0:
        return row, "survived"
    if verdict == "TIMEOUT":
        return row, "timeout"
    if verdict == "FAIL":
        return row, "killed"
    return row, "error"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="dv/mutants/known.tsv")
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none")
    args = parser.parse_args()

    if not os.path.exists(args.table):
        sys.exit("no mutant table %s" % args.table)
    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("no mutants selected")

    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(root, build, args.timeout, row), rows))

    # survivors already known: id, a tab, the reason (a waiver or the test still to be written)
    known = {}
    if os.path.exists(args.known):
        with open(args.known) as listing:
            for line in listing:
                if line[:1].isdigit():
                    key, _, reason = line.rstrip("\n").partition("\t")
                    known[key] = reason

    killed = 0
    open_rows = 0
    with open(os.path.join(build, "results.tsv"), "w") as results:
        for row, outcome in outcomes:
            killed += outcome == "killed"
            note = ""
            if outcome != "killed":
                if row["id"] in known:
                    note = "\t(known: %s)" % known[row["id"]]
                else:
                    open_rows += 1
            line = "%s\t%s\t%s:%s\t%s\t%s%s" % (row["id"], row["unit"], row["file"],
                                               row["line"], row["test"], outcome, note)
            results.write(line + "\n")
            print(line)
    print("%d killed, %d not killed, %d of them not yet known" %
          (killed, len(outcomes) - killed, open_rows))
    sys.exit(0 if open_rows == 0 else 1)


if __name__ == "__main__":
    main()
