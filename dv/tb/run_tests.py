#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run and tally the top-level test list
# =============================================================================
import argparse
import os
import re
import select
import shlex
import shutil
import subprocess
import sys
import threading
import time


# =============================================================================
# Test list and known failures
# =============================================================================
def read_list(path, builds, suites, scope=None):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4:
                raise SystemExit(f"{path}:{number}: expected name, suite, builds, timeout and arguments")
            entries.append(fields)
    names = {fields[0] for fields in entries}
    if scope:
        scope.check(names, path)

    tests = []
    for build in builds:
        rank = 0
        for fields in entries:
            name, suite, only, timeout = fields[:4]
            if suite not in suites or not (only == "all" or build in only.split(",")):
                continue
            if suite == "main" and only == "all":
                rank += 1
            if scope and not scope.keeps(build, name, suite, rank - 1):
                continue
            tests.append((build, name, int(timeout), fields[4:]))
    return tests


# =============================================================================
# CI scope
# =============================================================================
class Scope:
    """Tests that CI runs on each build.

    The offset of the share follows the place of a build among the reduced
    builds, so every main test runs on at least one of them.
    """

    def __init__(self, share, reduced, features, release):
        self.share = share
        self.reduced = reduced
        self.features = {}
        for item in features:
            build, _, names = item.partition("=")
            if build not in reduced:
                raise SystemExit(f"run_tests: --feature names {build}, which is not a reduced build")
            self.features[build] = {name for name in names.split(",") if name}
        self.release = {name for name in release.split(",") if name}

    def check(self, names, path):
        wanted = set(self.release)
        for group in self.features.values():
            wanted |= group
        missing = sorted(wanted - names)
        if missing:
            raise SystemExit(f"run_tests: CI scope names {', '.join(missing)}, which {path} does not hold")
        if self.share < 1 or self.share > len(self.reduced):
            raise SystemExit(f"run_tests: --share must be 1 to {len(self.reduced)}")

    def keeps(self, build, name, suite, rank):
        if name in self.release:
            return False
        if build not in self.reduced or suite == "smoke":
            return True
        if name in self.features.get(build, ()):
            return True
        return rank >= 0 and rank % self.share == self.reduced.index(build) % self.share


def scope_of(args):
    if args.scope == "all":
        return None
    return Scope(args.share, [build for build in args.reduced.split(",") if build], args.feature, args.release_only)


def read_known(path):
    """Map name or name@build to the failure reasons listed for it."""
    known = {}
    if not os.path.exists(path):
        raise SystemExit(f"run_tests: known-failures list {path} is missing")
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            reason = " ".join(fields[1].split()) if len(fields) > 1 else ""
            if not reason:
                raise SystemExit(f"{path}:{number}: {fields[0]} is listed without the reason of its failure")
            known.setdefault(fields[0], []).append(reason)
    return known


def listed_reasons(known, build, name):
    return known.get(f"{name}@{build}", []) + known.get(name, [])


# A failure is expected only for the reason it is listed with. The listed
# text must appear in the failure reason of the run, with runs of white
# space taken as one space, so a listed test that fails for another reason
# is reported as a failure.
def expected_reason(known, build, name, reason):
    seen = " ".join(reason.split())
    for listed in listed_reasons(known, build, name):
        if listed in seen:
            return listed
    return None


# =============================================================================
# Run slots
# =============================================================================
class Slots:
    """Run slots shared with make through its jobserver, when there is one.

    The runner's own make job is one slot. Every further run takes a token
    from the jobserver and gives it back when it ends, so the runners of all
    builds, the harness builds and the unit tests share the -j limit. A
    runner with reserved slots takes none, because a run that waits for a
    token behind the other builds can hold back the whole of make test.
    """

    def __init__(self, jobs, reserved=False):
        self.jobs = max(1, jobs)
        self.fd = None
        self.own_free = True
        self.active = 0
        self.tokens = []
        self.lock = threading.Condition()
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and not reserved:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fd = None

    def acquire(self):
        with self.lock:
            while self.active >= self.jobs:
                self.lock.wait()
            self.active += 1
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return None
                if self.fd is None:
                    # Without a jobserver the -j limit of the runner alone applies
                    return "local"
            ready, _, _ = select.select([self.fd], [], [], 0.5)
            if ready:
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    continue
                if token:
                    return token

    def release(self, token):
        if token not in (None, "local"):
            os.write(self.fd, token)
        with self.lock:
            if token is None:
                self.own_free = True
            self.active -= 1
            self.lock.notify_all()


# =============================================================================
# One run
# =============================================================================
def run_one(binary, build, name, timeout, arguments, plusargs, logs, target="test"):
    os.makedirs(logs, exist_ok=True)
    log_path = os.path.join(logs, name + ".log")
    command = [binary] + arguments + ["--target", target] + plusargs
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
    return build, name, passed, reason, start, elapsed, cpu, figures


# =============================================================================
# Tally
# =============================================================================
def verdict_of(known, build, name, passed, reason):
    reasons = listed_reasons(known, build, name)
    if passed:
        return ("XPASS", "passed, but listed as a known failure") if reasons else ("PASS", "")
    if expected_reason(known, build, name, reason) is not None:
        return "XFAIL", reason
    if reasons:
        return "FAIL", f"{reason} (listed as a known failure for: {'; '.join(reasons)})"
    return "FAIL", reason


def closing_line(counts):
    passed = counts["PASS"] + counts["XPASS"]
    closing = f"{passed} passed, {counts['FAIL']} failed"
    if counts["XFAIL"]:
        closing += f", {counts['XFAIL']} expected failures"
    return closing


def run(args, builds):
    tests = read_list(args.list, builds, args.suite.split(","), scope_of(args))
    if args.only:
        tests = [test for test in tests if test[1] in args.only.split(",")]
    known = read_known(args.known)
    plusargs = shlex.split(args.plusargs)
    release_only = {name for name in args.release_only.split(",") if name}
    if args.results and os.path.exists(args.results):
        os.remove(args.results)
    if args.cover_dir:
        shutil.rmtree(args.cover_dir, ignore_errors=True)
        os.makedirs(args.cover_dir)

    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}
    records = []
    if not tests:
        print(f"run_tests: no tests selected for {args.builds}")
        counts["FAIL"] += 1

    # Longest first, so that the perf tests do not finish the run alone
    order = sorted(tests, key=lambda test: -test[2])
    slots = Slots(args.jobs, args.reserved)
    printing = threading.Lock()
    threads = []
    start = time.time()

    def worker(token, build, name, timeout, arguments):
        try:
            binary = os.path.abspath(os.path.join(args.bins, build, "wry_tb"))
            logs = os.path.join(args.logs, build, "logs")
            extra = [f"+wry_cov_file={os.path.abspath(args.cover_dir)}/{name}.dat"] if args.cover_dir else []
            target = "test-all" if name in release_only else "test"
            result = run_one(binary, build, name, timeout, arguments, plusargs + extra, logs, target)
        finally:
            slots.release(token)
        build, name, passed, reason, begin, elapsed, cpu, figures = result
        verdict, detail = verdict_of(known, build, name, passed, reason)
        with printing:
            counts[verdict] += 1
            records.append((build, name, verdict, begin - start, elapsed, cpu, detail))
            print(f"{verdict:5} {build:8} {name:24} {elapsed:7.1f} s {cpu:7.1f} s CPU  {detail}".rstrip())
            for figure in figures:
                print(f"      {figure}")
            sys.stdout.flush()

    for build, name, timeout, arguments in order:
        token = slots.acquire()
        thread = threading.Thread(target=worker, args=(token, build, name, timeout, arguments))
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()

    wall = time.time() - start
    cpu_total = sum(record[5] for record in records)
    print(f"top-level {args.builds}: {len(tests)} runs in {wall:.0f} s, {cpu_total:.0f} s CPU, "
          f"{counts['XPASS']} listed as known failures passed, logs in {args.logs}/<build>/logs")
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            for build, name, verdict, offset, elapsed, cpu, detail in sorted(records):
                handle.write(f"{build}\t{name}\t{verdict}\t{offset:.1f}\t{elapsed:.1f}\t{cpu:.1f}\t{detail}\n")
        # The tally of make test judges recorded runs, so that a failure on
        # one build does not stop make from starting the other builds.
        return 0
    print(closing_line(counts))
    return 1 if counts["FAIL"] else 0


# =============================================================================
# Closing line of make test
# =============================================================================
def read_results(path):
    records = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 7 or fields[2] not in ("PASS", "FAIL", "XFAIL", "XPASS"):
                raise ValueError(f"{path}:{number}: unparsed line {text.strip()!r}")
            records[(fields[0], fields[1])] = (fields[2], float(fields[4]), float(fields[5]), fields[6])
    return records


def summary(args, builds):
    counts = {"PASS": 0, "FAIL": 0, "XFAIL": 0, "XPASS": 0}

    # Unit targets
    for target in args.units.split():
        path = os.path.join(args.unit_status, target)
        status = open(path, encoding="utf-8").read().strip() if os.path.exists(path) else "no status file"
        if status == "PASS":
            counts["PASS"] += 1
        else:
            counts["FAIL"] += 1
            print(f"FAIL  unit     {target:24} {status}")

    # Top-level runs of every build
    tests = read_list(args.list, builds, args.suite.split(","), scope_of(args))
    cpu = 0.0
    for build in builds:
        path = os.path.join(args.bins, build, "results.tsv")
        try:
            records = read_results(path)
        except (OSError, ValueError) as error:
            print(f"FAIL  {build:8} {'':24} no usable results ({error})")
            records = {}
        for test in [test for test in tests if test[0] == build]:
            record = records.get((build, test[1]))
            if record is None:
                counts["FAIL"] += 1
                print(f"FAIL  {build:8} {test[1]:24} no result recorded")
                continue
            counts[record[0]] += 1
            cpu += record[2]
            if record[0] in ("FAIL", "XFAIL"):
                print(f"{record[0]:5} {build:8} {test[1]:24} {record[3]}")
    print(f"test: {len(args.units.split())} unit targets, {len(tests)} top-level runs on {len(builds)} builds "
          f"({args.scope} scope), {cpu:.0f} s CPU in top-level runs")
    print(closing_line(counts))
    return 1 if counts["FAIL"] else 0


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests, or tally make test.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--bins", required=True, help="folder holding <build>/wry_tb")
    parser.add_argument("--builds", required=True, help="comma-separated builds")
    parser.add_argument("--suite", default="smoke,main")
    parser.add_argument("--scope", choices=("all", "ci"), default="all", help="whole list, or the CI selection")
    parser.add_argument("--share", type=int, default=1, help="CI runs one in SHARE main tests on a reduced build")
    parser.add_argument("--reduced", default="", help="comma-separated reduced builds, in offset order")
    parser.add_argument("--feature", action="append", default=[], help="BUILD=test,test run in CI on that build")
    parser.add_argument("--release-only", default="", help="comma-separated tests left out of the CI scope")
    parser.add_argument("--logs", default="")
    parser.add_argument("--jobs", type=int, default=2, help="most runs at once")
    parser.add_argument("--reserved", action="store_true", help="take the run slots beside the jobserver, not from it")
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--results", default="", help="file to record one line per run in")
    parser.add_argument("--cover-dir", default="", help="folder for one coverage data file per run")
    parser.add_argument("--summary", action="store_true", help="tally recorded results, run nothing")
    parser.add_argument("--units", default="", help="unit targets counted by --summary")
    parser.add_argument("--unit-status", default="", help="folder of unit target status files")
    args = parser.parse_args()

    builds = [build for build in args.builds.split(",") if build]
    if args.summary:
        return summary(args, builds)
    if not args.logs:
        parser.error("--logs is needed to run tests")
    return run(args, builds)


if __name__ == "__main__":
    sys.exit(main())
