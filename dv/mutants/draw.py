#!/usr/bin/env python3
# ============================================================================
# draw.py : draw planted-fault lines and append them to the table
# ============================================================================
"""Draw RTL lines for planted faults and append rows to table.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the data path, and each line gets the first operator of
the fixed list that applies to it. Rows already in the table are kept.
A later draw can be limited to some files or line ranges of them:
draw.py COUNT SEED FILE[:FIRST-LAST]... An odd count gives the extra row to
control logic.
"""
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "table.tsv")

# Fixed operator list, tried in order.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r" < ", " <= "),
    ("plus-to-minus", r"(?<=\S) \+ (?=\S)", " - "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("drop-invert", r"~(?=[a-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\S) & (?=\S)", " | "),
    ("bitor-to-bitand", r"(?<=\S) \| (?=\S)", " & "),
    ("invert-value", r"(?<=<= )(.*);$", r"~(\1);"),
]

# A line that moves or computes data, masks or addresses is data path, and
# every other statement is control.
DATA_WORDS = re.compile(
    r"data|wdata|rdata|\bbe\b|_be_|poison|syndrome|ecc|laddr|tag|chunk|mask|amo|"
    r"merge|owner|flit|granule|word|byte")
SKIP = re.compile(r"\bfor\s*\(|rst_n|\$|initial|assert|`")


def candidates(units, ranges=None):
    rows = []
    for unit, files in units.items():
        for path in files:
            spans = (ranges or {}).get(path)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    if spans and not any(first <= number <= last for first, last in spans):
                        continue
                    code = text.split("//")[0]
                    if SKIP.search(code):
                        continue
                    if not code.strip() or code.lstrip().startswith(("`", "input", "output",
                                                                     "parameter", "localparam",
                                                                     "wire", "reg", "integer",
                                                                     "module", "genvar")):
                        continue
                    for name, pattern, new in OPERATORS:
                        if re.search(pattern, code):
                            kind = "data" if DATA_WORDS.search(code) else "control"
                            mutated = re.sub(pattern, new, text.rstrip("\n"), count=1)
                            rows.append((unit, path, number, name, kind,
                                         text.rstrip("\n"), mutated))
                            break
    return rows


def shuf(lines, count, seed):
    source = os.path.join(ROOT, "build", "mutants-seed")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", source],
                         input="\n".join(lines) + "\n", capture_output=True, text=True,
                         check=True)
    return [line for line in out.stdout.split("\n") if line]


def main():
    units = {}
    tests = {}
    with open(os.path.join(HERE, "units.tsv")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            unit, test, paths = line.rstrip("\n").split("\t")[:3]
            units[unit] = paths.split()
            tests[unit] = test
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    seed = sys.argv[2] if len(sys.argv) > 2 else "schilthorn"
    only = set()
    ranges = {}
    for arg in sys.argv[3:]:
        path, _, span = arg.partition(":")
        only.add(path)
        if span:
            first, _, last = span.partition("-")
            ranges.setdefault(path, []).append((int(first), int(last or first)))
    if only:
        units = {unit: [p for p in paths if p in only] for unit, paths in units.items()}
        missing = only - {p for paths in units.values() for p in paths}
        if missing:
            sys.exit("draw.py: not in units.tsv: " + " ".join(sorted(missing)))
    rows = candidates(units, ranges)
    drawn = set()
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line[:1].isdigit():
                    fields = line.split("\t")
                    drawn.add("%s:%s" % (fields[2], fields[3]))
    keyed = {"%s:%d" % (r[1], r[2]): r for r in rows if "%s:%d" % (r[1], r[2]) not in drawn}
    control = [k for k, r in keyed.items() if r[4] == "control"]
    data = [k for k, r in keyed.items() if r[4] == "data"]
    picked = shuf(control, count - count // 2, seed) + shuf(data, count // 2, seed + "-data")
    # New ids follow the highest one, because rows whose lines are gone leave gaps.
    last = 0
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            ids = [int(line.split("\t")[0]) for line in handle if line[:1].isdigit()]
            last = max(ids, default=0)
    with open(TABLE, "a") as handle:
        if last == 0:
            handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of\n"
                         "# the RTL, never in the product, to show that its test catches it.\n"
                         "# id\tunit\tfile\tline\toperator\tkind\ttest\told\tnew\n")
        for index, key in enumerate(picked, last + 1):
            unit, path, number, name, kind, old, new = keyed[key]
            handle.write("%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\n" % (
                index, unit, path, number, name, kind, tests[unit], old, new))


if __name__ == "__main__":
    main()
