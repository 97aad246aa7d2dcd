#!/usr/bin/env python3
"""Draw RTL lines for one-line mutants and write dv/mutants/mutants.tsv."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["csr", "ingress", "shaper", "tx", "rx", "guard", "target", "complete"]

# Test that should catch a fault in each unit. Top-level tests unless named in a unit list.
UNIT_TEST = {
    "csr": "csr",
    "ingress": "sizes",
    "shaper": "multi",
    "tx": "tx_small_1",
    "rx": "rx_all_1",
    "guard": "guard",
    "target": "target_random_1",
    "complete": "complete_random_1",
}

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|==|!=|<=?(?!=)|>=?|&&|\|\||"
    r"_valid|_ready|state|_busy|_full|_empty|count|ptr|pending")
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|inout|logic|wire|reg|bit|int|"
    r"localparam|parameter|typedef|function|endfunction|task|endtask|begin|end\b|"
    r"else\s*begin|default:|generate|endgenerate|genvar|assign\s+\w+\s*=\s*'0;|\)|\(|"
    r"always|initial|for\s*\(|case|endcase|assert|assume|cover|[a-z_]+\s*:$)")


def unit_files(root, unit):
    """RTL files named in rtl/<unit>.f, in order."""
    files = []
    with open(os.path.join(root, "rtl", unit + ".f")) as listing:
        for line in listing:
            line = line.strip()
            if line.endswith(".sv"):
                files.append(line)
    return files


def candidates(root):
    """Every mutable statement line of the units, outside assertion blocks."""
    rows = []
    for unit in UNITS:
        for path in unit_files(root, unit):
            in_checks = False
            with open(os.path.join(root, path)) as source:
                for number, text in enumerate(source, start=1):
                    stripped = text.strip()
                    if stripped.startswith("`ifndef SYNTHESIS"):
                        in_checks = True
                    elif stripped.startswith("`endif"):
                        in_checks = False
                    if in_checks or not stripped or SKIP.match(stripped):
                        continue
                    if not stripped.endswith(";") and not stripped.startswith("if"):
                        continue
                    kind = "control" if CONTROL_WORDS.search(stripped) else "data"
                    rows.append((unit, path, number, text.rstrip("\n"), kind))
    return rows


# Fault operators, tried in a fixed order starting at a row's own offset.
def op_invert(text):
    match = re.search(r"\bif \((.*)\)", text)
    if match:
        return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]
    return None


def op_swap_logic(text):
    if "&&" in text:
        return text.replace("&&", "||", 1)
    if "||" in text:
        return text.replace("||", "&&", 1)
    return None


def op_compare(text):
    for old, new in ((" <= ", None), (" >= ", " > "), (" < ", " <= "), (" > ", " >= "),
                     (" == ", " != "), (" != ", " == ")):
        # a nonblocking assignment is not a compare
        if old == " <= " or old not in text:
            continue
        return text.replace(old, new, 1)
    return None


def op_constant(text):
    for pattern, new in ((r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"\+ 1\b", "+ 2"),
                         (r"- 1\b", "- 2"), (r"'1\b", "'0")):
        if re.search(pattern, text):
            return re.sub(pattern, new, text, count=1)
    return None


def op_stuck(text):
    match = re.match(r"^(\s*[\w\[\]\.]+\s*(<=|=)\s*)(.+);\s*$", text)
    if match and match.group(3).strip() not in ("'0", "'1"):
        return match.group(1) + "'0;"
    return None


def op_drop(text):
    match = re.match(r"^(\s*)\w+_q(\[[^\]]*\])?\s*<=\s*.+;\s*$", text)
    if match:
        return match.group(1) + ";"
    return None


OPERATORS = [("invert", op_invert), ("swap_logic", op_swap_logic), ("compare", op_compare),
             ("constant", op_constant), ("stuck", op_stuck), ("drop_assign", op_drop)]


def mutate(text, offset):
    for step in range(len(OPERATORS)):
        name, operator = OPERATORS[(offset + step) % len(OPERATORS)]
        new = operator(text)
        if new is not None and new != text:
            return name, new
    return None, None


def shuffled(items, seed):
    """Order items with shuf, seeded so that a draw can be repeated."""
    # A repeated seed string makes shuf's permutation far from uniform, so the random source is a
    # SHA-256 stream in counter mode keyed by the seed.
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        for block in range(65536):
            source.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())
    try:
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="".join(item + "\n" for item in items),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source.name)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="hornshark")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=None,
                        help="rows in control logic, half the count when not given")
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    pool = candidates(args.root)
    keys = [str(index) for index in range(len(pool))]
    order = [pool[int(key)] for key in shuffled(keys, args.seed)]

    start = 0
    if os.path.exists(args.out):
        with open(args.out) as table:
            start = max([int(line.split("\t")[0]) for line in table if line[:1].isdigit()] or [0])
        taken = open(args.out).read()
    else:
        taken = ""

    rows = []
    control = args.count // 2 if args.control is None else args.control
    per_kind = {"control": control, "data": args.count - control}
    for unit, path, number, text, kind in order:
        if per_kind[kind] == 0 or "\t%s\t%d\t" % (path, number) in taken:
            continue
        operator, new = mutate(text, len(rows))
        if operator is None:
            continue
        per_kind[kind] -= 1
        rows.append((unit, path, number, kind, operator, text.strip(), new.strip()))
        if not any(per_kind.values()):
            break

    if any(per_kind.values()):
        sys.exit("not enough candidate lines: %s" % per_kind)

    with open(args.out, "a") as table:
        if start == 0:
            table.write("# drawn with shuf, seed %s\n" % args.seed)
            table.write("id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
        else:
            table.write("# added with shuf, seed %s\n" % args.seed)
        for index, (unit, path, number, kind, operator, old, new) in enumerate(rows):
            table.write("%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\n" % (
                start + index + 1, unit, path, number, kind, operator, old, new,
                UNIT_TEST[unit]))
    print("%d mutants written to %s" % (len(rows), args.out))


if __name__ == "__main__":
    main()
