#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : table and pass or fail of unit layouts
# =============================================================================
import re
import sys
from pathlib import Path

SLACK_KEYS = ["WC_setup_ps", "WC_hold_ps", "BC_setup_ps", "BC_hold_ps",
              "WC_recovery_ps", "WC_removal_ps", "BC_recovery_ps", "BC_removal_ps"]
RESULT_KEYS = ["routed", "unrouted", "cells", "macros", "area_um2"] + SLACK_KEYS
RUN_KEYS = ["revision", "size", "resumed", "wall_s"]
DRC_LINE = re.compile(r"\s*(violation type:|srcs:|bbox|congestion|comment|id:)")
NUMBER = re.compile(r"-?[0-9]+(\.[0-9]+)?$")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = ([0-9]+)|Completing [0-9]+% with ([0-9]+) violations")


def read_pairs(path, prefix, keys, defaults=None):
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    values = {}
    for line in path.read_text().splitlines():
        if prefix and not line.startswith(prefix):
            continue
        fields = line[len(prefix):].split()
        if len(fields) != 2 or fields[0] not in keys or fields[0] in values:
            raise ValueError(f"unparsed line in {path}: {line}")
        values[fields[0]] = fields[1]
    for key, value in (defaults or {}).items():
        values.setdefault(key, value)
    missing = [key for key in keys if key not in values]
    if missing:
        raise ValueError(f"{path} lacks {' '.join(missing)}")
    return values


def drc_count(path):
    if not path.is_file():
        raise ValueError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ValueError(f"unparsed line in {path}: {line}")
        count += "violation type:" in line
    return count


def progress(base, unit):
    logs = sorted((base / "logs" / "asap7" / unit / "base").glob("[0-9]_*.log"))
    if not logs:
        return "not started"
    step = logs[-1].stem.removesuffix(".tmp")
    counts = ROUTE_VIOLATIONS.findall(logs[-1].read_text(errors="replace"))
    if counts:
        violations = "".join(counts[-1])
        return f"not finished, in {step} at {violations} violations"
    return f"not finished, in {step}"


def unit_row(outdir, unit):
    base = outdir / unit
    if not (base / "run.txt").is_file():
        raise ValueError(progress(base, unit))
    # Runs from before resuming was possible have no resumed line.
    run = read_pairs(base / "run.txt", "", RUN_KEYS, {"resumed": "none"})
    result = read_pairs(base / "sta_pnr.log", "wry_result ", RESULT_KEYS)
    for key in RESULT_KEYS:
        if not NUMBER.match(result[key]):
            raise ValueError(f"{unit}: {key} is {result[key]}")
    drc = drc_count(base / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt")

    problems = []
    if result["routed"] != "1" or result["unrouted"] != "0":
        problems.append(f"{result['unrouted']} unrouted nets")
    if drc:
        problems.append(f"{drc} DRC violations")
    for key in SLACK_KEYS:
        if float(result[key]) < 0:
            problems.append(f"negative {key}")
    row = [unit, run["revision"], run["size"], result["cells"], result["macros"],
           result["area_um2"], *[result[key] for key in SLACK_KEYS], str(drc),
           result["unrouted"], run["wall_s"], run["resumed"]]
    return row, problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py OUTDIR UNIT...")
    outdir = Path(sys.argv[1])
    header = ["unit", "revision", "size", "cells", "macros", "area_um2", "WC_setup", "WC_hold",
              "BC_setup", "BC_hold", "WC_recov", "WC_remov", "BC_recov", "BC_remov", "drc",
              "unrouted", "wall_s", "resumed"]
    line = ("{:<12} {:>10} {:>6} {:>8} {:>6} {:>9} {:>9} {:>8} {:>9} {:>8} {:>9} {:>8} {:>9}"
            " {:>8} {:>5} {:>8} {:>7} {:>12}  {}")
    print(line.format(*header, "result"))
    failed = 0
    for unit in sys.argv[2:]:
        try:
            row, problems = unit_row(outdir, unit)
        except ValueError as error:
            print(line.format(unit, *["-"] * (len(header) - 1), f"FAIL {error}"))
            failed += 1
            continue
        failed += bool(problems)
        print(line.format(*row, "FAIL " + ", ".join(problems) if problems else "PASS"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
