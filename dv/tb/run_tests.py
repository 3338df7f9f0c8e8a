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
import time


def read_list(path, build, suites):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                raise SystemExit(f"{path}:{number}: expected name, suite, builds, timeout and arguments")
            name, suite, builds, timeout = fields[:4]
            if suite not in suites:
                continue
            if builds != "all" and build not in builds.split(","):
                continue
            tests.append((name, int(timeout), fields[4:]))
    return tests


def read_known(path, build):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            name, _, only = fields[0].partition("@")
            if only and only != build:
                continue
            known[name] = fields[1] if len(fields) > 1 else ""
    return known


def run_one(binary, name, timeout, arguments, plusargs, logs, build):
    log_path = os.path.join(logs, name + ".log")
    command = [binary] + arguments + ["--target", "test BUILD=" + build] + plusargs
    start = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, check=False)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        output += f"\nrun_tests: timed out after {timeout} s\n"
        code = None
    except OSError as error:
        output = f"run_tests: cannot run {binary}: {error}\n"
        code = None
    elapsed = time.time() - start
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(" ".join(shlex.quote(part) for part in command) + "\n" + output)

    # A pass needs both the exit status and the closing result line
    lines = [line for line in output.splitlines() if line.startswith("result ")]
    passed = code == 0 and bool(lines) and lines[-1] == "result PASS"
    if code is None:
        reason = "timed out" if "timed out" in output else "could not run"
    elif lines and lines[-1].startswith("result FAIL"):
        reason = lines[-1][len("result FAIL: "):]
    elif code < 0:
        reason = f"killed by signal {-code}"
    elif not lines:
        reason = f"no result line (exit status {code})"
    else:
        reason = f"exit status {code}"
    if "assertion failed" in reason:
        errors = [line for line in output.splitlines() if "%Error" in line]
        if errors:
            reason += ": " + errors[0].split("%Error: ", 1)[-1]
    figures = [line for line in output.splitlines() if line.startswith("target ")]
    return name, passed, reason, elapsed, figures


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests of one build.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--suite", default="smoke,main")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    tests = read_list(args.list, args.build, args.suite.split(","))
    if args.only:
        tests = [test for test in tests if test[0] in args.only.split(",")]
    known = read_known(args.known, args.build)
    os.makedirs(args.logs, exist_ok=True)
    plusargs = shlex.split(args.plusargs)
    binary = os.path.abspath(args.bin)

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    if not tests:
        print(f"run_tests: no tests selected for build {args.build}")
        counts["FAIL"] += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, binary, name, timeout, arguments, plusargs, args.logs, args.build)
                   for name, timeout, arguments in tests]
        for future in futures:
            name, passed, reason, elapsed, figures = future.result()
            if passed:
                verdict = "XPASS" if name in known else "PASS"
                detail = "listed as a known failure" if name in known else ""
            else:
                verdict = "XFAIL" if name in known else "FAIL"
                detail = reason
            counts[verdict] += 1
            print(f"{verdict:5} {args.build:8} {name:24} {elapsed:6.1f} s  {detail}".rstrip())
            for figure in figures:
                print(f"      {figure}")
            sys.stdout.flush()

    passed = counts["PASS"] + counts["XPASS"]
    failed = counts["FAIL"] + counts["XFAIL"]
    print(f"{args.build}: {counts['XFAIL']} expected failures, {counts['XPASS']} unexpected passes, "
          f"logs in {args.logs}")
    print(f"{passed} passed, {failed} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
