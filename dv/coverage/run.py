#!/usr/bin/env python3
"""Builds the testbenches in Verilator with coverage, runs every listed test and merges the data."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "--timescale",
    "1ns/1ps",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    # The bus models and the HBM model drive their outputs from more than one process, which
    # Verilator reports but simulates as written.
    "-Wno-MULTIDRIVEN",
    "-fno-inline-funcs-eager",
]

# Verilator inlines every testbench task at each call, which leaves coroutines of several MB of
# C++ that the compiler needs minutes for at any optimization. We compile the files that hold
# coroutines unoptimized and without the precompiled header (built at another level), and the
# design at -O1, where it runs several times faster than unoptimized.
OPT_RULES = """OPT_FAST := -O1
OPT_SLOW := -O0
OPT_GLOBAL := -O1
"""

PASS_WORD = re.compile(r"\bPASS(ED)?\b")
FAIL_WORD = re.compile(r"\bFAIL(ED)?\b")
SIM_ERROR = re.compile(r"%(Error|Fatal)")

# What a known issue may waive: a rate miss that the testbench tags with its figure, and an
# assertion named by its label
RATE_MISS = re.compile(r"ERROR \[\d+\] rate miss (\w+): ")
ASSERTION = re.compile(r"%Error: \S+:\d+: Assertion failed in ([\w.]+): ")
FAILED_COUNT = re.compile(r"TEST \S+ FAILED with (\d+) errors ")
END_FATAL = re.compile(r"(\[\d+\] )?%Fatal: \S+:\d+: .*: test failed$")
END_STOP = re.compile(r"%Error: \S+:\d+: Verilog \$stop$")


class Bench:
    def __init__(self, name, files, top, tests):
        self.name = name
        self.files = files
        self.top = top
        self.tests = tests


class Test:
    def __init__(self, bench, name, seed, args):
        self.bench = bench
        self.name = name
        self.seed = seed
        # a define, in either spelling, is a compile option and gets a build of its own
        self.defines = sorted(a for a in args if a.startswith(("-D", "+define+")))
        self.plusargs = [a for a in args if a.startswith("+") and a not in self.defines]
        self.verdict = "NOT RUN"
        self.seconds = 0
        self.cpu = 0
        # checks that a known issue waives, None when the test is not listed
        self.known = None
        self.waived = False

    @property
    def variant(self):
        if not self.defines:
            return self.bench.name
        names = (re.sub(r"^(-D|\+define\+)", "", d) for d in self.defines)
        tag = "_".join(n.split("=")[0].lower() for n in names)
        return f"{self.bench.name}_{tag}"


def read_list(path, bench):
    tests = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        tests.append(Test(bench, fields[0], fields[1], fields[2:]))
    return tests


def find_benches(root):
    benches = []
    top = Bench("top", "dv/tb.f", "hsk_tb", [])
    top.tests = read_list(root / "dv/tests/tests.list", top)
    benches.append(top)
    for unit_dir in sorted((root / "dv/unit").iterdir()):
        unit = unit_dir.name
        test_list = unit_dir / "tests.list"
        files = unit_dir / f"tb_{unit}.f"
        if not (test_list.is_file() and files.is_file()):
            continue
        bench = Bench(unit, str(files.relative_to(root)), f"tb_{unit}", [])
        bench.tests = read_list(test_list, bench)
        benches.append(bench)
    return benches


def call(cmd, cwd, stream, limit=None):
    """Runs a command to its end or the limit. Returns its exit code (124 at the limit) and the
    user and system seconds it and its children took, which the machine's load does not inflate."""
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=stream, stderr=subprocess.STDOUT)
    expired = threading.Event()
    timer = None
    if limit:
        timer = threading.Timer(limit, lambda: (expired.set(), proc.kill()))
        timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    return 124 if expired.is_set() else proc.returncode, usage.ru_utime + usage.ru_stime


def build(root, out, bench, defines, variant, build_jobs, reuse=False):
    obj = out / "obj" / variant
    if reuse and (obj / "Vtb").is_file():
        print(f"REUSED {variant}", flush=True)
        return variant, True
    shutil.rmtree(obj, ignore_errors=True)
    obj.mkdir(parents=True, exist_ok=True)
    log = out / "logs" / f"build_{variant}.log"
    cmd = (
        ["verilator"]
        + VERILATOR_FLAGS
        + defines
        + ["--top-module", bench.top, "-f", bench.files, "--Mdir", str(obj), "-o", "Vtb"]
    )
    start = time.time()
    with open(log, "w") as stream:
        stream.write(" ".join(cmd) + "\n")
        stream.flush()
        rc, cpu = call(cmd, root, stream)
        if rc == 0:
            rules = [OPT_RULES]
            for source in sorted(obj.glob("*.cpp")):
                if re.search(r"^VlCoroutine", source.read_text(errors="replace"), re.M):
                    rules.append(f"{source.stem}.o: OPT_FAST := -O0\n")
                    rules.append(f"{source.stem}.o: VK_PCH_I_FAST :=\n")
            (obj / "opt.mk").write_text("".join(rules))
            makefiles = sorted(p.name for p in obj.glob("V*.mk") if not p.name.endswith("_classes.mk"))
            cmd = ["make", "-j", str(build_jobs), "-C", str(obj)]
            for name in makefiles:
                cmd += ["-f", name]
            cmd += ["-f", "opt.mk"]
            stream.write(" ".join(cmd) + "\n")
            stream.flush()
            rc, make_cpu = call(cmd, root, stream)
            cpu += make_cpu
    ok = rc == 0 and (obj / "Vtb").is_file()
    print(f"{'BUILT' if ok else 'BUILD FAILED'} {variant} {time.time() - start:.0f}s {cpu:.0f}s CPU",
          flush=True)
    (out / "logs" / f"build_{variant}.cpu").write_text(f"{cpu:.0f}\n")
    return variant, ok


def waived(text, checks):
    """A listed test's failure is waived only when the test ran to its report, every failure that
    it printed is one of the named checks, and the report counts exactly its rate misses."""
    misses = 0
    named = 0
    counted = None
    reports = 0
    after_fatal = False
    for line in text.splitlines()[1:]:
        follows_fatal, after_fatal = after_fatal, False
        miss = RATE_MISS.match(line)
        assertion = ASSERTION.search(line)
        if miss:
            if miss.group(1) not in checks:
                return False
            misses += 1
        elif assertion:
            if assertion.group(1).rsplit(".", 1)[-1] not in checks:
                return False
            named += 1
        elif line.startswith("TEST "):
            reports += 1
            count = FAILED_COUNT.match(line)
            if count:
                counted = int(count.group(1))
            elif not PASS_WORD.search(line) or FAIL_WORD.search(line):
                return False
        elif END_FATAL.match(line) and counted is not None:
            after_fatal = True
        elif END_STOP.match(line) and follows_fatal:
            pass
        elif SIM_ERROR.search(line) or FAIL_WORD.search(line) or line.startswith("ERROR"):
            return False
    if reports != 1 or misses + named == 0:
        return False
    return misses == (counted if counted is not None else 0)


def run_test(root, out, test, limit):
    binary = out / "obj" / test.variant / "Vtb"
    data = out / "data" / f"{test.bench.name}.{test.name}.dat"
    log = out / "logs" / f"{test.bench.name}.{test.name}.log"
    data.unlink(missing_ok=True)
    cmd = [str(binary), f"+verilator+seed+{test.seed}", f"+verilator+coverage+file+{data}"]

    # +init=random starts the design from random register and memory contents
    if "+init=random" in test.plusargs:
        cmd.append("+verilator+rand+reset+2")
    # A listed test runs on past an assertion to its own report, so that a waiver never hides
    # what the rest of the test would have found
    if test.known is not None:
        cmd.append("+verilator+error+limit+100000")
    cmd += test.plusargs

    start = time.time()
    with open(log, "w") as stream:
        stream.write(" ".join(cmd) + "\n")
        stream.flush()
        rc, test.cpu = call(cmd, root, stream, limit)
    test.seconds = time.time() - start

    text = log.read_text(errors="replace")
    if rc == 124:
        test.verdict = "TIMEOUT"
    elif (rc == 0 and PASS_WORD.search(text) and not FAIL_WORD.search(text)
          and not SIM_ERROR.search(text)):
        test.verdict = "PASS"
    else:
        test.verdict = "FAIL"
        test.waived = test.known is not None and rc in (0, 1) and waived(text, test.known)
    if not data.is_file():
        test.verdict = "FAIL" if test.verdict == "PASS" else test.verdict
        print(f"no coverage data from {test.bench.name}.{test.name}", flush=True)
    print(f"{test.verdict:7} {test.bench.name}.{test.name} {test.seconds:.0f}s {test.cpu:.0f}s CPU",
          flush=True)
    return test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("-o", "--out", default="build/coverage")
    parser.add_argument("-s", "--timeout", type=int, default=1800)
    parser.add_argument("-k", "--known", action="append",
                        help="known-issue lists, 'name check[,check...] reason' a line (default:"
                        " the test list's own and the one of failures seen only in the coverage"
                        " build)")
    parser.add_argument("--bench", action="append", help="only these benches (top or a unit)")
    parser.add_argument("--test", action="append", help="only these tests")
    parser.add_argument("--list", help="coverage list: 'bench test' runs, '!bench test' does not")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a build already in the output folder instead of building anew")
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[2]
    out = (root / args.out).resolve()
    for folder in ("obj", "data", "logs"):
        (out / folder).mkdir(parents=True, exist_ok=True)
    for stale in (out / "data").glob("*.dat"):
        stale.unlink()

    benches = find_benches(root)
    listed = {(t.bench.name, t.name) for b in benches for t in b.tests}
    if args.bench:
        benches = [b for b in benches if b.name in args.bench]
    tests = [t for b in benches for t in b.tests]
    if args.test:
        tests = [t for t in tests if t.name in args.test]
    if args.list:
        # "bench test" runs, "!bench test" was measured and adds nothing; a test that the list
        # does not name is newer than the list and runs
        dropped = set()
        named = set()
        for line in (root / args.list).read_text().splitlines():
            fields = line.split("#")[0].split()
            if fields:
                named.add((fields[0].lstrip("!"), fields[1]))
                if fields[0].startswith("!"):
                    dropped.add((fields[0][1:], fields[1]))
        missing = named - listed
        if missing:
            print("not in the test lists: " + ", ".join(f"{b}.{t}" for b, t in sorted(missing)))
            return 1
        tests = [t for t in tests if (t.bench.name, t.name) not in dropped]
    if not tests:
        print("no test selected")
        return 1

    known = {}
    for known_name in args.known or ["dv/tests/known_issues.list", "dv/coverage/known_failures.txt"]:
        known_path = root / known_name
        if not known_path.is_file():
            print(f"no known-issue list {known_path}")
            return 1
        for line in known_path.read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) < 3:
                print(f"{known_path}: no check or no reason for {fields[0]}")
                return 1
            known.setdefault(fields[0], set()).update(fields[1].split(","))
    for test in tests:
        test.known = known.get(test.name)

    # builds: one per bench and set of defines, the largest first. A bench's tests start as
    # soon as its build is done, so the unit tests run while the top level still compiles.
    variants = {}
    for test in tests:
        variants.setdefault(test.variant, (test.bench, test.defines))
    order = sorted(variants, key=lambda v: (variants[v][0].name != "top", v))
    build_jobs = max(1, args.jobs // 2)

    # CPU seconds of the last coverage run, else of the simulator's, for the order of the runs
    last_times = {}
    table = out / "tests.txt"
    if table.is_file():
        for line in table.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) >= 5:
                last_times[fields[2]] = float(fields[4])
    durations = root / "dv/tests/durations.txt"
    if not last_times and durations.is_file():
        for line in durations.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2 and not line.startswith("#"):
                last_times[fields[0]] = float(fields[1])

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runs:
        with concurrent.futures.ThreadPoolExecutor(max_workers=min(2, args.jobs)) as builds:
            pending = {
                builds.submit(build, root, out, variants[v][0], variants[v][1], v, build_jobs,
                              args.reuse): v
                for v in order
            }
            for done in concurrent.futures.as_completed(pending):
                variant, ok = done.result()
                mine = [t for t in tests if t.variant == variant]
                if not ok:
                    for test in mine:
                        test.verdict = "NO BUILD"
                    continue
                # longest first, by the times of the last run
                mine.sort(key=lambda t: -last_times.get(t.name, 1e9))
                for test in mine:
                    runs.submit(run_test, root, out, test, args.timeout)

    # merge every data file, including those of failed tests
    data_files = sorted(str(p) for p in (out / "data").glob("*.dat"))
    merged = out / "merged.dat"
    status = 0
    if data_files:
        rc = subprocess.call(["verilator_coverage", "--write", str(merged)] + data_files, cwd=root)
        annotate = out / "annotate"
        shutil.rmtree(annotate, ignore_errors=True)
        subprocess.call(
            ["verilator_coverage", "--annotate", str(annotate), str(merged)],
            cwd=root,
            stdout=subprocess.DEVNULL,
        )
        if rc != 0:
            print("merging the coverage data failed")
            status = 1
    else:
        print("no coverage data")
        status = 1

    failed = [t for t in tests if t.verdict != "PASS" and not t.waived]
    known_failed = [t for t in tests if t.waived]
    with open(out / "tests.txt", "w") as table:
        for test in tests:
            table.write(f"{test.verdict}\t{test.bench.name}\t{test.name}\t{test.seconds:.0f}"
                        f"\t{test.cpu:.0f}\n")
    for test in known_failed:
        print(f"known issue: {test.bench.name}.{test.name} failed only in a listed check")
    for test in failed:
        print(f"failed: {test.bench.name}.{test.name} {test.verdict}")
    passed = sum(t.verdict == "PASS" for t in tests)
    print(f"{passed} passed, {len(failed)} failed, {len(known_failed)} known issues")
    if failed:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
