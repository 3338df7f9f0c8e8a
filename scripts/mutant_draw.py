#!/usr/bin/env python3
# =============================================================================
# mutant_draw.py : draw mutant lines and faults for the mutant table
# =============================================================================
"""Draws RTL lines with shuf and applies the first operator that fits.

Rows already in the table are kept; new draws only add rows.
"""
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("fill-zero-to-one", r"'0", "'1"),
]

CONTROL = re.compile(r"valid|ready|state|count|cnt|full|empty|busy|stall|"
                     r"credit|fence|grant|pend|hazard|hold|rotate|sampled")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|input|output|"
                  r"logic|typedef|module|endmodule|assert|cover)")


def candidates(files):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or "WRY_ASSERT" in text or "$" in text:
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    new = re.sub(pattern, replacement, text, count=1)
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((str(path), number, name, text, new, kind))
                    break
    return rows


def shuffled(rows, seed):
    keys = "\n".join(f"{r[0]}:{r[1]}" for r in rows) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile(prefix="wry_mutant_seed") as handle:
        handle.write(source)
        handle.flush()
        order = subprocess.run(["shuf", f"--random-source={handle.name}"],
                               input=keys, capture_output=True, text=True,
                               check=True).stdout.split()
    index = {f"{r[0]}:{r[1]}": r for r in rows}
    return [index[k] for k in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", required=True, help="unit:test pairs")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="wryneck")
    parser.add_argument("--kind", choices=["both", "control", "data"], default="both",
                        help="draw only control or only data lines")
    args = parser.parse_args()

    table = Path(args.table)
    existing = []
    if table.exists():
        existing = [l for l in table.read_text().splitlines()
                    if l and not l.startswith("#")]
    taken = {tuple(l.split("\t")[1:3]) for l in existing}

    tests = dict(pair.split(":") for pair in args.units.split(","))
    files = []
    for unit in tests:
        files += sorted(Path("rtl").glob(f"{unit}.sv"))
        files += sorted(Path("rtl").glob(f"{unit}_*.sv"))
    rows = shuffled(candidates(files), args.seed)

    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind != "both":
        want = {"control": 0, "data": 0}
        want[args.kind] = args.count
    added = []
    for path, number, name, old, new, kind in rows:
        if want[kind] == 0 or (path, str(number)) in taken:
            continue
        unit = Path(path).stem.split("_")[0] + "_" + Path(path).stem.split("_")[1]
        want[kind] -= 1
        added.append((path, number, name, old.strip(), new.strip(), kind,
                      tests[unit]))

    # Ids are never reused, so a row that left the table keeps its number
    start = max([int(l.split("\t")[0][1:]) for l in existing] + [0]) + 1
    with table.open("a") as handle:
        if not existing:
            handle.write("# id\tfile\tline\toperator\tkind\ttest\told\tnew\n")
        for offset, (path, number, name, old, new, kind, test) in enumerate(added):
            handle.write(f"M{start + offset:02d}\t{path}\t{number}\t{name}\t"
                         f"{kind}\t{test}\t{old}\t{new}\n")
    print(f"mutant_draw: added {len(added)} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
