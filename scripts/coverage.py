#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage of the RTL
# =============================================================================
import argparse
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
COVER_SV = "dv/coverage/wry_cover.sv"
COVER_CPP = "dv/coverage/wry_cov_write.cpp"
EXCLUSIONS = "dv/coverage/exclusions.tsv"


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def run(command, log, **options):
    with open(log, "w", encoding="utf-8") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                              check=False, **options).returncode


# -----------------------------------------------------------------------------
# Harness build and suite run
# -----------------------------------------------------------------------------
def build(args, out):
    obj = os.path.join(out, "obj")
    os.makedirs(obj, exist_ok=True)
    command = shlex.split(args.verilate) + [
        "--coverage-line", "--coverage-user", "-Mdir", obj,
        "-CFLAGS", args.cflags + ' -DTB_BUILD=\\"full\\"',
        COVER_SV] + shlex.split(args.sources) + [os.path.join(ROOT, COVER_CPP)]
    print("coverage: building the full harness with coverage")
    log = os.path.join(out, "build.log")
    if run(command, log) != 0:
        fail(f"harness did not build, see {log}")
    os.makedirs(os.path.join(out, "full"), exist_ok=True)
    shutil.copy(os.path.join(obj, "wry_tb"), os.path.join(out, "full", "wry_tb"))


def run_suite(args, out):
    data = os.path.join(out, "data")
    shutil.rmtree(data, ignore_errors=True)
    os.makedirs(data)
    command = [sys.executable, "dv/tb/run_tests.py", "--list", args.list, "--known", args.known,
               "--bins", out, "--builds", "full", "--logs", out, "--jobs", str(args.jobs),
               "--plusargs", f"{args.plusargs} +wry_cov_dir={data}"]
    print("coverage: running the test list on the full build")
    log = os.path.join(out, "suite.log")
    status = run(command, log)
    with open(log, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    summary = [line for line in lines if line.startswith("top-level:")]
    if not summary:
        fail(f"no closing line from the runner, see {log}")
    runs = int(summary[-1].split()[1])
    print("coverage: " + summary[-1])
    if status != 0:
        fail(f"the suite has unexpected failures, see {log}")
    files = sorted(glob.glob(os.path.join(data, "*.dat")))
    if len(files) != runs:
        fail(f"{len(files)} coverage files for {runs} runs, see {log}")
    return files


# -----------------------------------------------------------------------------
# Reports of verilator_coverage
# -----------------------------------------------------------------------------
def merge(files, out):
    merged = os.path.join(out, "merged.dat")
    info = os.path.join(out, "coverage.info")
    log = os.path.join(out, "merge.log")
    if run(["verilator_coverage", "--write", merged] + files, log) != 0:
        fail(f"verilator_coverage could not merge, see {log}")
    if run(["verilator_coverage", "--write-info", info, merged], log) != 0:
        fail(f"verilator_coverage could not write the info file, see {log}")
    annotated = os.path.join(out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    if run(["verilator_coverage", "--annotate", annotated, merged], log) != 0:
        fail(f"verilator_coverage could not annotate, see {log}")
    return merged, info


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                current = text[3:]
            elif text.startswith("DA:") and current:
                line, count = text[3:].split(",")[:2]
                lines[current][int(line)] = max(lines[current].get(int(line), 0), int(count))
            elif text.startswith("BRDA:") and current:
                line, block, branch, count = text[5:].split(",")
                hits = 0 if count == "-" else int(count)
                branches[current][(int(line), block, branch)] = hits
            elif text in ("end_of_record", "TN:verilator_coverage") or text.startswith(
                    ("TN:", "BRF:", "BRH:", "LF:", "LH:", "FNF:", "FNH:")):
                continue
            else:
                fail(f"{path}:{number}: unparsed line {text!r}")
    return lines, branches


def read_cover_points(path):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text.startswith("C "):
                continue
            match = pattern.match(text)
            if not match:
                fail(f"{path}: unparsed line {text[:60]!r}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
            if fields.get("page", "").startswith("v_user"):
                label = fields.get("o") or fields.get("h", "").split(".")[-1]
                points[label] = points.get(label, 0) + int(match.group(2))
    return points


def read_port_covers(out):
    counts = defaultdict(int)
    logs = glob.glob(os.path.join(out, "full", "logs", "*.log"))
    if not logs:
        fail("no test logs to read port cover points from")
    for log in logs:
        with open(log, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if text.startswith("cover "):
                    fields = text.split()
                    if not fields[-1].isdigit():
                        fail(f"{log}: unparsed cover line {text.strip()!r}")
                    counts[" ".join(fields[1:-1])] += int(fields[-1])
    return counts


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions():
    rules = []
    with open(os.path.join(ROOT, EXCLUSIONS), encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                fail(f"{EXCLUSIONS}:{number}: expected file, first text, last text and reason")
            rules.append((number, *fields))
    return rules


def excluded_lines(rules):
    lines = defaultdict(set)
    for number, path, first, last, _ in rules:
        try:
            with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
                source = handle.read().split("\n")
        except OSError:
            fail(f"{EXCLUSIONS}:{number}: no file {path}")
        starts = [index for index, text in enumerate(source) if first in text]
        if not starts:
            fail(f"{EXCLUSIONS}:{number}: no line of {path} holds {first!r}")
        for start in starts:
            end = start
            if last != "-":
                while end < len(source) and last not in source[end]:
                    end += 1
                if end == len(source):
                    fail(f"{EXCLUSIONS}:{number}: no line after {first!r} holds {last!r}")
            lines[path].update(range(start + 1, end + 2))
    return lines


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(info, merged, out):
    lines, branches = read_info(info)
    rules = read_exclusions()
    skip = excluded_lines(rules)
    rtl = sorted(path for path in set(lines) | set(branches) if path.startswith("rtl/"))
    if not rtl:
        fail("no RTL file in the coverage report")

    print()
    print(f"{'File':28} {'Lines':>13} {'':>7} {'Branches':>13} {'':>7}")
    totals = [0, 0, 0, 0, 0, 0]
    holes = []
    for path in rtl:
        line_points = {n: c for n, c in lines[path].items() if n not in skip[path]}
        branch_points = {k: c for k, c in branches[path].items() if k[0] not in skip[path]}
        excluded = (len(lines[path]) - len(line_points)) + (len(branches[path]) - len(branch_points))
        line_hit = sum(1 for c in line_points.values() if c)
        branch_hit = sum(1 for c in branch_points.values() if c)
        totals[0] += line_hit
        totals[1] += len(line_points)
        totals[2] += branch_hit
        totals[3] += len(branch_points)
        totals[4] += excluded
        print(f"{path:28} {line_hit:6}/{len(line_points):<6} {percent(line_hit, len(line_points)):6.1f}%"
              f" {branch_hit:6}/{len(branch_points):<6} {percent(branch_hit, len(branch_points)):6.1f}%")
        holes += [f"{path}:{n} line" for n, c in sorted(line_points.items()) if not c]
        holes += [f"{path}:{k[0]} branch {k[2]}" for k, c in sorted(branch_points.items()) if not c]
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':28} {totals[0]:6}/{totals[1]:<6} {line_total:6.1f}%"
          f" {totals[2]:6}/{totals[3]:<6} {branch_total:6.1f}%")
    print(f"{totals[4]} points excluded by {len(rules)} rules in {EXCLUSIONS}")

    print()
    print("Points not reached:")
    for hole in holes:
        print(f"  {hole}")

    # Cover points inside the design and at the ports
    points = read_cover_points(merged)
    ports = read_port_covers(out)
    print()
    print(f"{'Cover point':56} {'Count':>10}")
    for name, count in sorted(points.items()):
        print(f"{name:56} {count:10}")
    for name, count in sorted(ports.items()):
        print(f"{'port: ' + name:56} {count:10}")
    missed = [name for name, count in points.items() if count == 0]
    missed += ["port: " + name for name, count in ports.items() if count == 0]

    print()
    status = 0
    if not points:
        print("coverage: no cover point found in the coverage data")
        status = 1
    if not ports:
        print("coverage: no port cover point found in the test logs")
        status = 1
    if line_total < TARGET:
        print(f"coverage: line coverage {line_total:.1f}% is below {TARGET:.0f}%")
        status = 1
    if branch_total < TARGET:
        print(f"coverage: branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")
        status = 1
    for name in missed:
        print(f"coverage: cover point {name} was never hit")
        status = 1
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"{len(points) + len(ports) - len(missed)} of {len(points) + len(ports)} cover points hit")
    print("coverage: PASS" if status == 0 else "coverage: FAIL")
    return status


def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL over the top-level test list.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--verilate", required=True, help="harness Verilator command of the full build")
    parser.add_argument("--cflags", required=True)
    parser.add_argument("--sources", required=True, help="harness and model C++ sources")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true", help="report on the data of the last run")
    args = parser.parse_args()

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            fail(f"{tool} not found")
    if not args.verilate.strip() or not args.sources.strip():
        fail("no harness build command from dv/tb/tb.mk")

    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    if args.report_only:
        files = sorted(glob.glob(os.path.join(out, "data", "*.dat")))
        if not files:
            fail("no coverage data from an earlier run")
    else:
        build(args, out)
        files = run_suite(args, out)
    merged, info = merge(files, out)
    return report(info, merged, out)


if __name__ == "__main__":
    sys.exit(main())
