#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import os
import re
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

WATCHDOG = "dv/mutants/hsk_mutant_watchdog.sv"
CYCLES = "dv/mutants/cycles.tsv"
MAX_WAIVED = 2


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


def read_pairs(path):
    pairs = {}
    if os.path.exists(path):
        with open(path) as listing:
            for line in listing:
                if line.strip() and not line.startswith("#"):
                    key, _, value = line.rstrip("\n").partition("\t")
                    pairs[key] = value
    return pairs


def suite_of(root, test):
    """The suite that lists the test, and the test's own line of that list."""
    for listing, files, top, dut in SUITES:
        path = os.path.join(root, listing)
        if not os.path.exists(path):
            continue
        with open(path) as tests:
            for line in tests:
                if line.split()[:1] == [test]:
                    return (listing, files, top, dut), line.strip()
    return None, None


def prepare(root, work, row):
    """Copy the RTL and apply one row (none for a clean copy). Returns None or why it failed."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    for shared in ("dv", "formal"):
        os.symlink(os.path.abspath(os.path.join(root, shared)), os.path.join(work, shared))
    if row is None:
        return None
    target = os.path.join(work, row["file"])
    with open(target) as source:
        lines = source.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or " ".join(lines[index].split()) != " ".join(row["old"].split()):
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as source:
        source.writelines(lines)
    return None


def locate(root, row):
    """The line that holds a row's statement now: its own line, or the one line of the file that
    matches it. Returns the line number and None, or 0 and why it cannot be placed."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return 0, "file gone"
    with open(path) as source:
        lines = [" ".join(line.split()) for line in source]
    old = " ".join(row["old"].split())
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index] == old:
        return index + 1, None
    found = [number + 1 for number, line in enumerate(lines) if line == old]
    if len(found) == 1:
        return found[0], None
    return 0, "line gone" if not found else "line ambiguous (%s)" % ", ".join(map(str, found))


def check_row(root, build, row):
    number, reason = locate(root, row)
    if reason is None:
        placed = dict(row, line=str(number))
        work = os.path.join(build, "check_m%02d" % int(row["id"]))
        reason = prepare(root, work, placed) or (None if builds(work) else "build error")
        shutil.rmtree(work, ignore_errors=True)
    return row, number, reason


def check_rows(root, build, table, rows, renumber, jobs):
    """Places every row on the present RTL and checks that its mutant still builds."""
    moved = {}
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: check_row(root, build, row), rows))
    for row, number, reason in outcomes:
        if reason is None and number != int(row["line"]):
            moved[row["id"]] = number
        state = reason or ("moved to %d" % number if row["id"] in moved else "in place")
        failed += reason is not None
        print("%s\t%s:%s\t%s" % (row["id"], row["file"], row["line"], state))
    if renumber and moved:
        with open(table) as source:
            lines = source.readlines()
        for index, line in enumerate(lines):
            fields = line.split("\t")
            if fields[0] in moved:
                fields[3] = str(moved[fields[0]])
                lines[index] = "\t".join(fields)
        with open(table, "w") as source:
            source.writelines(lines)
    print("%d rows, %d moved, %d cannot run" % (len(rows), len(moved), failed))
    return failed == 0


def prove_equivalent(root, build, row, timeout):
    """Proves a surviving row equal to the RTL with its miter, dv/mutants/equiv/m<id>.sby, on a
    copy of its module renamed with a _mutant suffix."""
    script = os.path.join(root, "dv", "mutants", "equiv", "m%s.sby" % row["id"])
    if not os.path.exists(script):
        return "no miter %s" % os.path.relpath(script, root)
    number, reason = locate(root, row)
    if reason:
        return reason
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(root, row["file"])) as source:
        lines = source.readlines()
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    text = re.sub(r"\bmodule\s+%s\b" % module, "module %s_mutant" % module, "".join(lines), count=1)
    os.makedirs(os.path.join(build, "equiv"), exist_ok=True)
    with open(os.path.join(build, "equiv", module + "_mutant.sv"), "w") as copy:
        copy.write(text)
    # the miter names the copy under the default build folder
    work = os.path.join(build, "equiv", "m%s" % row["id"])
    with open(script) as original, open(work + ".sby", "w") as copy:
        copy.write(original.read().replace("build/mutants/equiv/",
                                           os.path.join(build, "equiv") + "/"))
    result = subprocess.run(["timeout", str(timeout), "sby", "-f", "-d", work, work + ".sby"],
                            cwd=root,
                            capture_output=True, text=True, env=dict(os.environ, TMPDIR="/tmp"))
    with open(work + ".log", "w") as log:
        log.write(result.stdout + result.stderr)
    return "proved equivalent" if result.returncode == 0 else "not proved (see %s.log)" % work


def run_test(root, work, test, limit, timeout):
    """Runs one test in the work copy with the cycle watchdog bound into its testbench top.

    Returns the runner's verdict (PASS, FAIL, TIMEOUT, NOBUILD or ERROR), the cycles the test
    ran and its log.
    """
    suite, line = suite_of(root, test)
    if suite is None:
        return "NO TEST", 0, ""
    listing, files, top, dut = suite
    with open(os.path.join(work, "watchdog_bind.sv"), "w") as bind:
        bind.write("bind %s hsk_mutant_watchdog u_mutant_watchdog (.clk_i(clk));\n" % top)
    with open(os.path.join(work, "run.f"), "w") as run_files:
        run_files.write("-f %s\n%s\nwatchdog_bind.sv\n" % (files, WATCHDOG))
    with open(os.path.join(work, "run.list"), "w") as run_list:
        run_list.write("%s +mutant_cycles=%d\n" % (line, limit))

    out = os.path.join(work, "test")
    result = subprocess.run([os.path.join(root, "tools", "run_tests.sh"), "-j", "1",
                             "-C", work, "-o", out, "-s", str(timeout), "-f", "run.f",
                             "-t", top, "-m", dut, os.path.join(work, "run.list"), test],
                            capture_output=True, text=True)
    verdict = result.stdout.split()[0] if result.stdout.strip() else "ERROR"
    log = os.path.join(out, test + ".log")
    text = open(log, errors="replace").read() if os.path.exists(log) else ""
    match = re.search(r"MUTANT_CYCLES (\d+)", text)
    return verdict, int(match.group(1)) if match else 0, text


def builds(work):
    """A mutant that does not build is no kill. Used by --check; a run leaves the check to the
    test runner, which asks the simulator itself."""
    check = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "--top-module", "hsk_top", "-f", "rtl/hsk.f"],
                           cwd=work, capture_output=True, text=True)
    return check.returncode == 0


def run_row(root, build, limits, timeout, row):
    work = os.path.join(build, "m%02d" % int(row["id"]))
    reason = prepare(root, work, row)
    if reason:
        return row, reason, 0
    if row["test"] not in limits:
        return row, "no cycle limit", 0

    # the test runner checks that the simulator builds the copy before it runs the test
    verdict, cycles, text = run_test(root, work, row["test"], limits[row["test"]], timeout)
    if verdict == "NOBUILD":
        return row, "build error", 0
    if verdict == "PASS":
        return row, "survived", cycles
    if verdict == "FAIL":
        return row, "killed (watchdog)" if "mutant watchdog" in text else "killed", cycles
    if verdict == "TIMEOUT":
        return row, "wall-clock timeout", cycles
    return row, "error", cycles


def calibrate(root, build, tests, timeout, jobs):
    """Clean runs of each test, to set its cycle limit. Every clean run must pass."""

    def one(test):
        work = os.path.join(build, "clean_" + test)
        prepare(root, work, None)
        verdict, cycles, _ = run_test(root, work, test, 0, timeout)
        return test, verdict, cycles

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = list(pool.map(one, sorted(tests)))
    bad = [(test, verdict) for test, verdict, cycles in runs if verdict != "PASS" or cycles == 0]
    for test, verdict in bad:
        print("clean run of %s: %s" % (test, verdict))
    if bad:
        sys.exit(1)
    limits = read_pairs(os.path.join(root, CYCLES))
    for test, _, cycles in runs:
        limits[test] = str(2 * cycles + 20000)
        print("%s\t%d cycles clean" % (test, cycles))
    with open(os.path.join(root, CYCLES), "w") as table:
        table.write("# Generated by dv/mutants/run.py --calibrate from clean runs: test, tab, the\n")
        table.write("# cycle limit of its mutant runs (twice the clean run plus 20,000 cycles).\n")
        for test in sorted(limits):
            table.write("%s\t%s\n" % (test, limits[test]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a run")
    parser.add_argument("--known", default="dv/mutants/known.tsv")
    parser.add_argument("--calibrate", action="store_true",
                        help="set the cycle limits from clean runs of the table's tests")
    parser.add_argument("--check", action="store_true",
                        help="only place every row on the present RTL and build its mutant")
    parser.add_argument("--renumber", action="store_true",
                        help="with --check, write moved line numbers back to the table")
    parser.add_argument("--equiv", action="store_true",
                        help="prove the selected rows equal to the RTL with their miters")
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none")
    args = parser.parse_args()

    if not os.path.exists(args.table):
        sys.exit("no mutant table %s" % args.table)
    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("no mutants selected")

    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    if args.equiv:
        verdicts = [(row["id"], prove_equivalent(root, build, row, args.timeout)) for row in rows]
        for ident, verdict in verdicts:
            print("%s\t%s" % (ident, verdict))
        sys.exit(0 if all(verdict == "proved equivalent" for _, verdict in verdicts) else 1)
    if args.check:
        sys.exit(0 if check_rows(root, build, args.table, rows, args.renumber, args.jobs) else 1)
    if args.calibrate:
        calibrate(root, build, {row["test"] for row in rows}, args.timeout, args.jobs)
        return
    limits = {test: int(value) for test, value in read_pairs(os.path.join(root, CYCLES)).items()}

    # the slowest tests first, so that they do not trail at the end
    rows.sort(key=lambda row: -limits.get(row["test"], 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(root, build, limits, args.timeout, row),
                                 rows))
    outcomes.sort(key=lambda outcome: int(outcome[0]["id"]))

    # survivors already known: id, a tab, "waived: reason" or "open: what the test must check"
    known = read_pairs(args.known)
    killed = 0
    unknown = 0
    broken = 0
    waived = sum(reason.startswith("waived") for reason in known.values())
    with open(os.path.join(build, "results.tsv"), "w") as results:
        for row, outcome, cycles in outcomes:
            is_kill = outcome.startswith("killed")
            killed += is_kill
            note = ""
            # A row that could not run fails, known or not: it leaves the table or gets fixed.
            if not is_kill and outcome not in ("survived", "wall-clock timeout"):
                broken += 1
            elif not is_kill:
                if row["id"] in known:
                    note = "\t(known: %s)" % known[row["id"]]
                else:
                    unknown += 1
            line = "%s\t%s\t%s:%s\t%s\t%s\t%d cycles%s" % (row["id"], row["unit"], row["file"],
                                                        row["line"], row["test"], outcome,
                                                        cycles, note)
            results.write(line + "\n")
            print(line)
    print("%d killed, %d not killed, %d of them not in %s, %d could not run, %d waived "
          "(at most %d)" % (killed, len(outcomes) - killed, unknown, args.known, broken, waived,
                            MAX_WAIVED))
    sys.exit(0 if unknown == 0 and broken == 0 and waived <= MAX_WAIVED else 1)


if __name__ == "__main__":
    main()
