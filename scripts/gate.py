#!/usr/bin/env python3
# =============================================================================
# gate.py : gate-level reset check of a synthesized netlist
# =============================================================================
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

CLOCKS = {"clk_i", "clk_gated_i"}
RESET = "rst_ni"
RESET_CYCLES = 4
CHECK_CYCLES = 16

# Outputs that carry handshakes, status or configuration, as opposed to
# payload that is only meaningful while its valid is asserted
CONTROL = re.compile(r"(valid|ready|busy|idle|irq|_en_o|allow|sampled|degree|done|drop|cfg|"
                     r"fence|clear|load|epoch|pready|pslverr|pmu)")

MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
          "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
          "asap7sc7p5t_SIMPLE_RVT_TT_201020.v"]


def fail(message):
    print(f"gate: FAIL {message}", file=sys.stderr)
    sys.exit(1)


def ports(netlist, design):
    text = netlist.read_text()
    match = re.search(rf"^module {re.escape(design)}\((.*?)\);(.*?)^endmodule", text,
                      re.S | re.M)
    if not match:
        fail(f"module {design} not found in {netlist}")
    result = []
    for line in match.group(2).splitlines():
        found = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", line)
        if found:
            kind, high, low, name = found.groups()
            width = int(high) - int(low) + 1 if high else 1
            result.append((kind, name, width))
    if not result:
        fail(f"no ports found for {design}")
    return result


def testbench(design, port_list, checked):
    lines = ["`timescale 1ns / 1ps", "module gate_tb;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;", "  integer cycle;", "  integer unknown = 0;"]
    for kind, name, width in port_list:
        if name in CLOCKS or name == RESET:
            continue
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if kind == "input":
            lines.append(f"  reg {vector}{name} = {width}'d0;")
        else:
            lines.append(f"  wire {vector}{name};")
    connections = []
    for kind, name, width in port_list:
        signal = "clk" if name in CLOCKS else "rst_n" if name == RESET else name
        connections.append(f"    .{name}({signal})")
    lines += [f"  {design} dut (", ",\n".join(connections), "  );", "",
              "  always #1.25 clk = ~clk;", ""]
    lines.append("  task check;")
    lines.append("    begin")
    for name in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"gate: unknown {name} cycle %0d\", cycle);")
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]
    lines += ["  initial begin",
              f"    for (cycle = -{RESET_CYCLES}; cycle < 0; cycle = cycle + 1) "
              "@(negedge clk);",
              "    check;",
              "    rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);",
              "      check;",
              "    end",
              f"    $display(\"gate: result {len(checked)} outputs {CHECK_CYCLES + 1} checks "
              "%0d unknown\", unknown);",
              "    $finish;",
              "  end", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("outdir", type=Path)
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME must point to the OpenROAD flow")
    if not args.netlist.is_file():
        fail(f"no netlist {args.netlist}, run make synth DESIGN={args.design} first")
    models = [Path(flow_home) / "platforms/asap7/verilog/stdcell" / name for name in MODELS]
    models.append(Path(__file__).resolve().parent.parent / "syn" / "wry_macro_models.v")
    for model in models:
        if not model.is_file():
            fail(f"no cell model {model}")

    port_list = ports(args.netlist, args.design)
    names = {name for _, name, _ in port_list}
    if not CLOCKS & names or RESET not in names:
        fail(f"{args.design} has no clk_i or rst_ni")
    checked = [name for kind, name, _ in port_list if kind == "output" and CONTROL.search(name)]
    if not checked:
        fail(f"{args.design} has no control output to check")

    out = args.outdir / args.design
    out.mkdir(parents=True, exist_ok=True)
    tb = out / "gate_tb.v"
    tb.write_text(testbench(args.design, port_list, checked))
    (out / "checked.txt").write_text("\n".join(checked) + "\n")

    # Everything starts from X, since Icarus gives no register a value until
    # the reset or a clock edge does.
    sim = out / "gate_tb.vvp"
    compile_run = subprocess.run(["iverilog", "-g2005", "-o", str(sim), "-s", "gate_tb",
                                  str(tb), str(args.netlist)] + [str(m) for m in models],
                                 capture_output=True, text=True)
    (out / "compile.log").write_text(compile_run.stdout + compile_run.stderr)
    if compile_run.returncode != 0:
        fail(f"iverilog failed, see {out / 'compile.log'}")
    sim_run = subprocess.run(["vvp", "-n", str(sim)], capture_output=True, text=True,
                             timeout=3600)
    log = sim_run.stdout + sim_run.stderr
    (out / "sim.log").write_text(log)
    if sim_run.returncode != 0:
        fail(f"simulation failed, see {out / 'sim.log'}")

    result = re.search(r"gate: result (\d+) outputs (\d+) checks (\d+) unknown", log)
    if not result:
        fail(f"no result line in {out / 'sim.log'}")
    for line in log.splitlines():
        if line.startswith("gate: unknown"):
            print(line)
    outputs, checks, unknown = map(int, result.groups())
    print(f"gate: {args.design}: {outputs} control outputs, {checks} checks from the last "
          f"reset cycle, {unknown} unknown")
    if unknown:
        fail(f"{args.design}: {unknown} unknown control outputs after reset")
    print(f"gate: PASS {args.design}")


if __name__ == "__main__":
    main()
