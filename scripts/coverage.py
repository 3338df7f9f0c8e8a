#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage of the RTL
# =============================================================================
import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TARGET = 90.0
COVER_SV = "dv/coverage/wry_cover.sv"
PLAN = "dv/coverage/plan_points.txt"
EXCLUSIONS = "dv/coverage/exclusions.tsv"


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(1)


def run(command, log, **options):
    with open(log, "w", encoding="utf-8") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=ROOT,
                              check=False, **options).returncode


# -----------------------------------------------------------------------------
# Runs of the full build
# -----------------------------------------------------------------------------
def read_runs(args):
    expected = []
    with open(args.list, encoding="utf-8") as handle:
        for text in handle:
            fields = text.split("#", 1)[0].split()
            if len(fields) < 4 or fields[1] not in ("smoke", "main"):
                continue
            if fields[0] in args.release_only.split(","):
                continue
            if fields[2] == "all" or "full" in fields[2].split(","):
                expected.append(fields[0])
    if not expected:
        fail(f"no full-build test in {args.list}")

    runs = {}
    try:
        with open(args.results, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 7 or fields[0] != "full":
                    fail(f"{args.results}:{number}: unparsed line {text.strip()!r}")
                runs[fields[1]] = fields[2]
    except OSError:
        fail(f"no results of the full-build runs in {args.results}")

    missing = sorted(set(expected) - set(runs))
    if missing:
        fail(f"no recorded run of {', '.join(missing)} in {args.results}")
    failed = sorted(name for name, verdict in runs.items() if verdict == "FAIL")
    if failed:
        fail(f"the full-build runs have unexpected failures ({', '.join(failed)})")

    files = []
    for name in sorted(runs):
        path = os.path.abspath(os.path.join(args.data, name + ".dat"))
        if not os.path.exists(path):
            fail(f"run {name} left no coverage data file {path}")
        files.append(path)
    print(f"coverage: {len(files)} runs of the full build, "
          f"{sum(1 for verdict in runs.values() if verdict == 'XFAIL')} of them expected failures")
    return sorted(runs), files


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


def read_port_covers(logs, names):
    counts = defaultdict(int)
    for name in names:
        log = os.path.join(logs, name + ".log")
        try:
            with open(log, encoding="utf-8", errors="replace") as handle:
                for text in handle:
                    if text.startswith("cover "):
                        fields = text.split()
                        if len(fields) < 3 or not fields[-1].isdigit():
                            fail(f"{log}: unparsed cover line {text.strip()!r}")
                        counts[" ".join(fields[1:-1])] += int(fields[-1])
        except OSError:
            fail(f"no log {log} of run {name}")
    return counts


def read_plan():
    plan = []
    waived = {}
    with open(os.path.join(ROOT, PLAN), encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("waived "):
                name, sep, reason = text[len("waived "):].partition(" : ")
                if not sep or not reason.strip():
                    fail(f"{PLAN}: waived point without a reason: {text}")
                waived[name.strip()] = reason.strip()
            else:
                plan.append(text)
    if not plan:
        fail(f"no cover point in {PLAN}")
    return plan, waived


def read_property_names():
    with open(os.path.join(ROOT, COVER_SV), encoding="utf-8") as handle:
        names = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", handle.read(), re.M)
    if not names:
        fail(f"no cover property in {COVER_SV}")
    return names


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


def report(info, merged, names, args):
    lines, branches = read_info(info)
    rules = read_exclusions()
    skip = excluded_lines(rules)
    rtl = sorted(path for path in set(lines) | set(branches) if path.startswith("rtl/"))
    if not rtl:
        fail("no RTL file in the coverage report")

    # Lines and branches per file
    print()
    print(f"{'File':28} {'Lines':>13} {'':>7} {'Branches':>13} {'':>7}")
    totals = [0, 0, 0, 0, 0]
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

    # Cover properties bound into the design
    properties = read_cover_points(merged)
    missed = []
    print()
    print(f"{'Cover property':56} {'Count':>10}")
    for name in read_property_names():
        if name not in properties:
            print(f"{name:56} {'no data':>10}")
            missed.append(name)
            continue
        print(f"{name:56} {properties[name]:10}")
        if properties[name] == 0:
            missed.append(name)

    # Port cover points of the plan
    ports = read_port_covers(args.logs, names)
    plan, waived = read_plan()
    print()
    print(f"{'Port cover point':56} {'Count':>10}")
    for name in plan:
        print(f"{name:56} {ports.get(name, 0):10}")
        if not ports.get(name):
            missed.append("port: " + name)
    if waived:
        print()
        print(f"{'Waived port cover point':56} {'Count':>10}  Reason")
        for name, reason in waived.items():
            print(f"{name:56} {ports.get(name, 0):10}  {reason}")
    extra = sorted(name for name in ports if name not in plan and name not in waived)
    if extra:
        print()
        print(f"{'Printed by the testbench, not in the plan':56} {'Count':>10}")
        for name in extra:
            print(f"{name:56} {ports[name]:10}")

    # Verdict
    print()
    status = 0
    if line_total < TARGET:
        print(f"coverage: line coverage {line_total:.1f}% is below {TARGET:.0f}%")
        status = 1
    if branch_total < TARGET:
        print(f"coverage: branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")
        status = 1
    for name in missed:
        print(f"coverage: cover point {name} was never hit")
        status = 1
    points = len(read_property_names()) + len(plan)
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"{points - len(missed)} of {points} cover points hit")
    print("coverage: PASS" if status == 0 else "coverage: FAIL")
    return status


def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL over the full-build runs of make test.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--data", required=True, help="coverage data files of the runs, one per test")
    parser.add_argument("--results", required=True, help="results.tsv of the full-build runner")
    parser.add_argument("--logs", required=True, help="logs of the full-build runs")
    parser.add_argument("--list", required=True)
    parser.add_argument("--release-only", default="", help="comma-separated tests that CI leaves to make test-all")
    args = parser.parse_args()

    if not shutil.which("verilator_coverage"):
        fail("verilator_coverage not found")
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)
    names, files = read_runs(args)
    merged, info = merge(files, out)
    return report(info, merged, names, args)


if __name__ == "__main__":
    sys.exit(main())
