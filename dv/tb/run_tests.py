#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the top-level test list
# =============================================================================
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import threading
import time


def read_list(path, builds, suites):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                raise SystemExit(f"{path}:{number}: expected name, suite, builds, timeout and arguments")
            name, suite, only, timeout = fields[:4]
            if suite not in suites:
                continue
            for build in builds:
                if only == "all" or build in only.split(","):
                    tests.append((build, name, int(timeout), fields[4:]))
    return tests


def read_known(path):
    known = {}
    if not os.path.exists(path):
        raise SystemExit(f"run_tests: known-failures list {path} is missing")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            known[fields[0]] = fields[1] if len(fields) > 1 else ""
    return known


def listed(known, build, name):
    return f"{name}@{build}" in known or name in known


def run_one(binary, build, name, timeout, arguments, plusargs, logs):
    os.makedirs(logs, exist_ok=True)
    log_path = os.path.join(logs, name + ".log")
    command = [binary] + arguments + ["--target", "test"] + plusargs
    start = time.time()
    timed_out = threading.Event()
    cpu = 0.0
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT)
        except OSError as error:
            handle.write(f"run_tests: cannot run {binary}: {error}\n")
            process = None
        code = None
        if process:
            # wait4 gives the run's own CPU time, which the time budget is sized on
            timer = threading.Timer(timeout, lambda: (timed_out.set(), process.kill()))
            timer.start()
            _, status, usage = os.wait4(process.pid, 0)
            timer.cancel()
            process.returncode = os.waitstatus_to_exitcode(status)
            code = None if timed_out.is_set() else process.returncode
            cpu = usage.ru_utime + usage.ru_stime
            if timed_out.is_set():
                handle.write(f"\nrun_tests: timed out after {timeout} s\n")
    elapsed = time.time() - start
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        output = handle.read()

    # A pass needs both the exit status and the closing result line
    lines = output.splitlines()
    results = [line for line in lines if line.startswith("result ")]
    passed = code == 0 and bool(results) and results[-1] == "result PASS"
    if code is None:
        reason = "timed out" if timed_out.is_set() else "could not run"
    elif results and results[-1].startswith("result FAIL"):
        reason = results[-1][len("result FAIL: "):]
    elif code < 0:
        reason = f"killed by signal {-code}"
    elif not results:
        reason = f"no result line (exit status {code})"
    else:
        reason = f"exit status {code}"
    if "assertion failed" in reason:
        errors = [line for line in lines if "%Error" in line]
        if errors:
            reason += ": " + errors[0].split("%Error: ", 1)[-1]
    figures = [line for line in lines if line.startswith(("target ", "figure "))]
    return build, name, passed, reason, elapsed, cpu, figures


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--bins", required=True, help="folder holding <build>/wry_tb")
    parser.add_argument("--builds", required=True, help="comma-separated builds")
    parser.add_argument("--suite", default="smoke,main")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--prior-passed", type=int, default=0,
                        help="make targets that passed before this run, counted in the closing line")
    args = parser.parse_args()

    builds = [build for build in args.builds.split(",") if build]
    tests = read_list(args.list, builds, args.suite.split(","))
    if args.only:
        tests = [test for test in tests if test[1] in args.only.split(",")]
    known = read_known(args.known)
    plusargs = shlex.split(args.plusargs)

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    if not tests:
        print(f"run_tests: no tests selected for {args.builds}")
        counts["FAIL"] += 1

    # Longest first, so the perf tests do not finish the run alone
    order = sorted(tests, key=lambda test: -test[2])
    start = time.time()
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for build, name, timeout, arguments in order:
            binary = os.path.abspath(os.path.join(args.bins, build, "wry_tb"))
            logs = os.path.join(args.logs, build, "logs")
            futures.append(pool.submit(run_one, binary, build, name, timeout, arguments, plusargs, logs))
        for future in concurrent.futures.as_completed(futures):
            build, name, passed, reason, elapsed, cpu, figures = future.result()
            cpu_total += cpu
            expected = listed(known, build, name)
            if passed:
                verdict = "XPASS" if expected else "PASS"
                detail = "passed, but listed as a known failure" if expected else ""
            else:
                verdict = "XFAIL" if expected else "FAIL"
                detail = reason
            counts[verdict] += 1
            print(f"{verdict:5} {build:8} {name:24} {elapsed:7.1f} s {cpu:7.1f} s CPU  {detail}".rstrip())
            for figure in figures:
                print(f"      {figure}")
            sys.stdout.flush()

    wall = time.time() - start
    print(f"top-level: {len(tests)} runs on {len(builds)} builds in {wall:.0f} s, {cpu_total:.0f} s CPU, "
          f"{counts['XPASS']} listed as known failures passed, logs in {args.logs}/<build>/logs")
    if args.prior_passed:
        print(f"unit: {args.prior_passed} make targets passed before the top-level tests")
    passed = counts["PASS"] + counts["XPASS"] + args.prior_passed
    closing = f"{passed} passed, {counts['FAIL']} failed"
    if counts["XFAIL"]:
        closing += f", {counts['XFAIL']} expected failures"
    print(closing)
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
