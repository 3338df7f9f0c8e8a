#!/usr/bin/env python3
# =============================================================================
# gate_test.py : top-level test of a netlist against the model
# =============================================================================
import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TOP = "wry_top"
LIBERTY = ["asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
           "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz", "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"]
TREE_PATHS = ["rtl", "dv/tb", "dv/model", "dv/tests/cases"]
PLUSARGS = ["+verilator+rand+reset+2"]
LIBRARY_PREFIX = "gate_"
VERILATOR_FLAGS = ["--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-Wno-MULTIDRIVEN"]


def fail(message):
    print(f"gate-test: FAIL {message}", flush=True)
    sys.exit(1)


def say(message):
    print(f"gate-test: {message}", flush=True)


def measured(command, log, timeout=None):
    """Runs a command into a log and returns its status, wall time, CPU time
    and the peak resident memory of its largest process in MB."""
    start = time.time()
    timed_out = threading.Event()
    with open(log, "a", encoding="utf-8") as handle:
        handle.write("$ " + " ".join(shlex.quote(str(part)) for part in command) + "\n")
        handle.flush()
        process = subprocess.Popen([str(part) for part in command], stdout=handle, stderr=subprocess.STDOUT)
        timer = None
        if timeout:
            timer = threading.Timer(timeout, lambda: (timed_out.set(), process.kill()))
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
    code = None if timed_out.is_set() else os.waitstatus_to_exitcode(status)
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 1024


# =============================================================================
# Sources of the netlist revision
# =============================================================================
def export_tree(revision, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", f"{revision}^{{commit}}"],
                            capture_output=True, text=True)
    if commit.returncode != 0:
        fail(f"no commit {revision}")
    archive = subprocess.Popen(["git", "-C", str(ROOT), "archive", commit.stdout.strip()] + TREE_PATHS,
                               stdout=subprocess.PIPE)
    unpack = subprocess.run(["tar", "-x", "-C", str(tree)], stdin=archive.stdout)
    if archive.wait() != 0 or unpack.returncode != 0:
        fail(f"cannot export {revision} into {tree}")
    return commit.stdout.strip()


def test_arguments(tree, name):
    for line in (tree / "dv/tests/cases/top_tests.txt").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == name:
            return fields[4:]
    fail(f"no test {name} in the test list")


# =============================================================================
# Netlist modules, instances and ports
# =============================================================================
MODULE = re.compile(r"^module\s+(\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^\s+(\w+)\s+(?:#\(|\\?\S+\s+\()", re.M)
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule", "supply0", "supply1"}


def modules_of(text):
    """Module name to the set of types it instantiates."""
    result = {}
    starts = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
    for number, (start, name) in enumerate(starts):
        end = starts[number + 1][0] if number + 1 < len(starts) else len(text)
        body = text[start:end]
        result[name] = {match.group(1) for match in INSTANCE.finditer(body)} - KEYWORDS
    return result


def netlist_ports(text):
    match = re.search(rf"^module {TOP}\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        fail(f"no module {TOP} in the netlist")
    ports = {}
    for line in match.group(2).splitlines():
        found = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
        if found:
            kind, high, low, name = found.groups()
            ports[name] = (kind, int(high) - int(low) + 1 if high else 1)
    return ports


def rtl_ports(tree, out):
    """Port directions and widths of the RTL top, elaborated by slang."""
    files = [str(tree / line) for line in (tree / "rtl/wry.f").read_text().split()]
    dump = out / "rtl_ports.json"
    run = subprocess.run(["slang", "-q", "-I", str(tree / "rtl"), "--top", TOP, "--ast-json", str(dump),
                          "--ast-json-scope", TOP] + files, capture_output=True, text=True)
    if run.returncode != 0:
        fail(f"slang cannot elaborate the RTL top:\n{run.stdout}{run.stderr}")
    bodies = []

    def walk(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody" and node.get("name") == TOP:
                bodies.append(node)
                return
            for value in node.values():
                walk(value)
        elif isinstance(node, list):
            for value in node:
                walk(value)

    walk(json.loads(dump.read_text()))
    if len(bodies) != 1:
        fail(f"slang gave {len(bodies)} bodies of {TOP}")
    seen = {}
    for member in bodies[0].get("members", []):
        if member.get("kind") == "Port":
            seen[member["name"]] = (member["direction"], re.sub(r"^\d+ ", "", member["type"]))
    names = list(seen)

    # The widths of struct ports come from $bits in a module of constants
    probe = out / "rtl_widths.sv"
    lines = ["module gate_port_widths;"]
    for number, name in enumerate(names):
        lines.append(f"  localparam int p{number} = $bits({seen[name][1]});")
    probe.write_text("\n".join(lines + ["endmodule", ""]))
    widths_dump = out / "rtl_widths.json"
    run = subprocess.run(["slang", "-q", "-I", str(tree / "rtl"), "--top", "gate_port_widths", "--ast-json",
                          str(widths_dump), "--ast-json-scope", "gate_port_widths", str(probe)] + files,
                         capture_output=True, text=True)
    if run.returncode != 0:
        fail(f"slang cannot size the RTL ports:\n{run.stdout}{run.stderr}")
    values = {}

    def params(node):
        if isinstance(node, dict):
            if node.get("kind") == "Parameter" and re.fullmatch(r"p\d+", node.get("name", "")):
                values[int(node["name"][1:])] = int(str(node["value"]).split("'")[-1].lstrip("sdbh"), 10)
            for value in node.values():
                params(value)
        elif isinstance(node, list):
            for value in node:
                params(value)

    params(json.loads(widths_dump.read_text()))
    if len(values) != len(names):
        fail(f"slang gave {len(values)} port widths for {len(names)} ports")
    direction = {"In": "input", "Out": "output"}
    return {name: (direction.get(seen[name][0], seen[name][0]), values[number]) for number, name in enumerate(names)}


def check_ports(netlist, rtl):
    problems = []
    for name in sorted(set(netlist) | set(rtl)):
        if name not in netlist:
            problems.append(f"{name} missing from the netlist")
        elif name not in rtl:
            problems.append(f"{name} is not a port of the RTL")
        elif netlist[name] != rtl[name]:
            problems.append(f"{name} is {netlist[name][0]} of {netlist[name][1]} bits in the netlist and "
                            f"{rtl[name][0]} of {rtl[name][1]} bits in the RTL")
    if problems:
        fail("the netlist does not match the harness revision:\n  " + "\n  ".join(problems))


# =============================================================================
# Glue of a top whose units are netlists or RTL
# =============================================================================
def header_parameters(path):
    text = path.read_text()
    header = re.search(r"\bmodule\s+\w+[^;]*?#\((.*?)\)\s*\(", text, re.S)
    return set(re.findall(r"\bparameter\b[^=,;]*?\b(\w+)\s*=", header.group(1))) if header else set()


def edit_glue(text, gate, rtl_files):
    """Points the instances of unit netlists at their library wrappers, which
    take no parameters, and keeps only the parameters that an RTL unit
    declares in its module header."""
    lines = text.split("\n")
    result = []
    number = 0
    while number < len(lines):
        line = lines[number]
        opening = re.match(r"^(\s*)(\w+) #\($", line) or re.match(r"^(\s*)(\w+) (\S+) \($", line)
        if not opening or opening.group(2) not in set(gate) | set(rtl_files):
            result.append(line)
            number += 1
            continue
        indent, kind = opening.group(1), opening.group(2)
        block = []
        if line.endswith("#("):
            number += 1
            while not re.match(r"^\s*\) \S+ \($", lines[number]):
                block.append(lines[number])
                number += 1
        instance = lines[number].split()[-2]
        number += 1
        if kind in gate:
            result.append(f"{indent}{LIBRARY_PREFIX}{kind} {instance} (")
            continue
        keep = [entry.rstrip().rstrip(",") for entry in block
                if re.match(r"\s*\.(\w+)", entry).group(1) in rtl_files[kind]]
        if keep:
            result += [f"{indent}{kind} #(", ",\n".join(keep), f"{indent}) {instance} ("]
        else:
            result.append(f"{indent}{kind} {instance} (")
    return "\n".join(result)


def split_modules(text):
    """Module name to its text, for a netlist of several modules."""
    result = {}
    for match in MODULE.finditer(text):
        end = re.compile(r"^endmodule\b.*$", re.M).search(text, match.start())
        if not end:
            fail(f"module {match.group(1)} has no endmodule")
        result[match.group(1)] = text[match.start():end.end()] + "\n"
    return result


# =============================================================================
# Cell models
# =============================================================================
def cell_models(flow_home, out):
    models = out / "asap7_comb_cells.v"
    libs = []
    for name in LIBERTY:
        source = Path(flow_home) / "platforms/asap7/lib/NLDM" / name
        if not source.is_file():
            fail(f"no Liberty file {source}")
        target = out / name.replace(".gz", "")
        with open(target, "wb") as handle:
            if subprocess.run(["gzip", "-dc", str(source)], stdout=handle).returncode != 0:
                fail(f"cannot read {source}")
        libs.append(str(target))
    run = subprocess.run(["yosys", "-q", "-p", f"read_liberty -ignore_miss_func {' '.join(libs)}; "
                          f"write_verilog -noattr {models}"], capture_output=True, text=True)
    if run.returncode != 0 or not models.is_file():
        fail(f"yosys cannot write cell models from Liberty:\n{run.stdout}{run.stderr}")
    for lib in libs:
        os.remove(lib)
    return models


# =============================================================================
# Unit libraries
# =============================================================================
def build_library(unit, text, models, out, jobs, opt):
    """Verilates one unit netlist into a static library and its wrapper
    module. A library whose netlist, models and options are unchanged is kept,
    so the units can be built one by one as their netlists appear."""
    folder = out / unit
    name = LIBRARY_PREFIX + unit
    library = folder / "obj" / f"lib{name}.a"
    wrapper = folder / "obj" / f"{name}.sv"
    figures = folder / "figures.txt"
    key = hashlib.sha256(text.encode())
    for path in models:
        key.update(path.read_bytes())
    key.update(" ".join(VERILATOR_FLAGS + [opt]).encode())
    stamp = folder / "key.txt"
    if stamp.is_file() and stamp.read_text() == key.hexdigest() and library.is_file() and figures.is_file():
        return unit, library, wrapper, figures.read_text().strip() + " (built earlier)", None

    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    netlist = folder / f"{unit}.v"
    netlist.write_text(text)
    log = folder / "build.log"
    verilate = ["verilator", "--cc", "--lib-create", name, "--top-module", unit, "-Mdir", folder / "obj"]
    code, wall, cpu, memory = measured(verilate + VERILATOR_FLAGS + [netlist] + models, log)
    if code != 0:
        return unit, None, None, "", f"verilator failed on {unit}, see {log}"
    compile_run = ["make", "-j", str(jobs), "-C", folder / "obj", "-f", f"V{unit}.mk", f"lib{name}.a",
                   f"OPT_FAST={opt}", "OPT_SLOW=-O0", f"OPT_GLOBAL={opt}", "VM_PARALLEL_BUILDS=1"]
    code, compile_wall, compile_cpu, compile_memory = measured(compile_run, log)
    if code != 0 or not library.is_file():
        return unit, None, None, "", f"{unit} library did not compile, see {log}"
    result = (f"verilated in {wall:.0f} s, compiled in {compile_wall:.0f} s, {cpu + compile_cpu:.0f} s CPU, "
              f"{max(memory, compile_memory):.0f} MB")
    figures.write_text(result + "\n")
    stamp.write_text(key.hexdigest())
    return unit, library, wrapper, result, None


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True, help="netlist holding wry_top")
    parser.add_argument("--unit", type=Path, action="append", default=[], help="netlist of one unit")
    parser.add_argument("--revision", required=True, help="commit the netlist was synthesized from")
    parser.add_argument("--test", default="smoke_listwalk")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--opt", default="-O1", help="C++ optimization of the harness and the glue")
    # gcc takes about seven times as long on the netlist code at -O1, so the
    # unit libraries are built without optimization
    parser.add_argument("--unit-opt", default="-O0", help="C++ optimization of the unit libraries")
    parser.add_argument("--timeout", type=int, default=7200, help="seconds the test may run")
    parser.add_argument("--build-only", action="store_true", help="build the unit libraries and stop")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME must point to the OpenROAD flow")
    for path in [args.netlist] + args.unit:
        if not path.is_file():
            fail(f"no netlist {path}")
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    log.write_text("")

    # Harness, model and RTL of the netlist revision
    tree = out / "tree"
    commit = export_tree(args.revision, tree)
    arguments = test_arguments(tree, args.test)
    say(f"revision {commit}, test {args.test}: {' '.join(arguments)}")

    # Netlists and the units left in RTL
    texts = split_modules(args.netlist.read_text())
    if TOP not in texts:
        fail(f"no module {TOP} in {args.netlist}")
    for path in args.unit:
        unit_texts = split_modules(path.read_text())
        clash = set(unit_texts) & set(texts)
        if clash:
            fail(f"{path} defines {', '.join(sorted(clash))} again")
        texts.update(unit_texts)
    defined = {name: modules_of(text)[name] for name, text in texts.items()}
    rtl_list = [tree / line for line in (tree / "rtl/wry.f").read_text().split()]
    rtl_by_module = {path.stem: path for path in rtl_list}
    units = sorted(kind for kind in defined[TOP] if kind in rtl_by_module)
    gate_units = [unit for unit in units if unit in defined]
    rtl_units = [unit for unit in units if unit not in defined]
    for unit in gate_units:
        nested = sorted(defined[unit] & set(defined))
        if nested:
            fail(f"{unit} is not flat, it holds {', '.join(nested)}")
    say(f"gate-level: {TOP} glue{''.join(' ' + unit for unit in gate_units)}")
    say(f"RTL: {' '.join(rtl_units) if rtl_units else 'none'}")

    check_ports(netlist_ports(texts[TOP]), rtl_ports(tree, out))
    say("ports of the netlist match the RTL of the revision")

    # Every cell must have a model
    comb = cell_models(flow_home, out)
    models = [ROOT / "dv/gate/wry_gate_cells.v", ROOT / "syn/wry_macro_models.v", comb]
    cells = set()
    for name in defined:
        cells |= defined[name]
    cells -= set(defined) | set(rtl_by_module)
    modelled = set()
    for path in models:
        modelled |= set(MODULE.findall(path.read_text()))
    missing = sorted(cells - modelled)
    if missing:
        fail(f"no simulation model of {', '.join(missing)}")
    instances = sum(len(re.findall(r"^\s+(?:\w+)\s+\\?\S+\s+\($", texts[name], re.M)) for name in
                    [TOP] + gate_units)
    say(f"{instances} instances of {len(cells)} cell and macro types")

    # One library per unit netlist, the largest first
    order = sorted(gate_units, key=lambda unit: -len(texts[unit]))
    workers = max(1, min(args.jobs, len(order)))
    libraries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(build_library, unit, texts[unit], models, out / "lib",
                               max(1, args.jobs // workers), args.unit_opt) for unit in order]
        for future in concurrent.futures.as_completed(futures):
            unit, library, wrapper, figures, error = future.result()
            if error:
                fail(error)
            libraries[unit] = (library, wrapper)
            say(f"{unit}: {figures}")
    if args.build_only:
        say("unit libraries built")
        return

    # Harness around the glue, the RTL units and the unit libraries
    design = out / "design.v"
    rtl_params = {unit: header_parameters(rtl_by_module[unit]) for unit in rtl_units}
    design.write_text(edit_glue(texts[TOP], set(gate_units), rtl_params))
    rtl_files = []
    if rtl_units:
        rtl_files = [path for path in rtl_list if path.stem != TOP and path.stem not in defined]
    sources = [tree / "dv/tb" / name for name in sorted(os.listdir(tree / "dv/tb")) if name.endswith(".cpp")]
    sources += [tree / "dv/model" / name for name in sorted(os.listdir(tree / "dv/model"))
                if name.endswith(".cpp") and not re.search(r"_(test|selftest|main)\.cpp$", name)]
    obj = out / "obj"
    if obj.exists():
        shutil.rmtree(obj)
    cflags = f"-std=c++17 -I{tree / 'dv/tb'} -I{tree / 'dv/model'} -DTB_BUILD=\\\"full\\\""
    verilate = ["verilator", "--cc", "--exe", "--assert", "-j", str(args.jobs), "-I" + str(tree / "rtl"),
                "--top-module", TOP, "-Mdir", obj, "-o", "wry_tb", "-CFLAGS", cflags] + VERILATOR_FLAGS
    verilate += rtl_files + [design] + models + [libraries[unit][1] for unit in gate_units]
    verilate += sources + [libraries[unit][0] for unit in gate_units]
    code, wall, cpu, memory = measured(verilate, log)
    if code != 0:
        fail(f"verilator failed, see {log}")
    compile_run = ["make", "-j", str(args.jobs), "-C", obj, "-f", "Vwry_top.mk", f"OPT_FAST={args.opt}",
                   "OPT_SLOW=-O0", f"OPT_GLOBAL={args.opt}", "VM_PARALLEL_BUILDS=1"]
    code, compile_wall, compile_cpu, compile_memory = measured(compile_run, log)
    if code != 0 or not (obj / "wry_tb").is_file():
        fail(f"the harness did not compile, see {log}")
    say(f"harness verilated in {wall:.0f} s, compiled in {compile_wall:.0f} s, {cpu + compile_cpu:.0f} s CPU, "
        f"{max(memory, compile_memory):.0f} MB")

    # Run
    run_log = out / f"{args.test}.log"
    run_log.write_text("")
    command = [obj / "wry_tb"] + arguments + ["--target", "gate-test"] + PLUSARGS
    code, wall, cpu, memory = measured(command, run_log, timeout=args.timeout)
    output = run_log.read_text(errors="replace")
    results = [line for line in output.splitlines() if line.startswith("result ")]
    cycles = re.findall(r"^cycles (\d+)$", output, re.M)
    say(f"{args.test}: {cycles[-1] if cycles else 'no'} cycles, {wall:.0f} s, {cpu:.0f} s CPU, "
        f"{memory:.0f} MB")
    if code is None:
        fail(f"{args.test} timed out after {args.timeout} s, see {run_log}")
    if code != 0 or not results or results[-1] != "result PASS":
        reason = results[-1] if results else f"no result line, exit status {code}"
        fail(f"{args.test}: {reason}, see {run_log}")
    say(f"PASS {args.test} at revision {commit}")


if __name__ == "__main__":
    resource.setrlimit(resource.RLIMIT_CORE, (0, 0))
    main()
