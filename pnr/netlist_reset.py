#!/usr/bin/env python3
# =============================================================================
# netlist_reset.py : reset from unknown state on a unit netlist in Icarus
# =============================================================================
"""Writes a testbench for the top module of a gate-level netlist, runs it in
Icarus with the ASAP7 cell models and the RAM models, and fails unless every
control output bit is known after reset. Every flop starts unknown, every
input other than a clock or reset is held at zero, the resets are held low
for 20 core cycles and the outputs are read 200 core cycles after release.
A control output is one bit wide or named for a handshake or status (see
CONTROL). Unknown bits of the other outputs are counted and printed."""

import argparse
import glob
import os
import re
import subprocess
import sys

CLOCK_HALF_PS = {"core_clk": 1111, "xgmii_clk": 3200}
RESET_CYCLES = 20
RUN_CYCLES = 200

# An unknown bit here fails the test.
CONTROL = re.compile(r"(valid|ready|done|last|hold|active|irq|busy|empty|full|pause|cut|txc)$")


def is_control(width, port):
    return width == 1 or CONTROL.search(port) is not None


def top_ports(netlist, top=None):
    text = open(netlist).read()
    if top:
        match = re.search(r"^module\s+\\?(%s)\s*\(" % re.escape(top), text, re.M)
    else:
        match = re.search(r"\(\*\s*top\s*=\s*1\s*\*\)\s*(?:\(\*[^*]*\*\)\s*)*module\s+(\w+)\s*\(", text)
    if not match:
        raise SystemExit("%s: no top module" % netlist)
    name = match.group(1)
    body = text[match.end():text.index("endmodule", match.end())]
    ports = []
    for direction, width, port in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body, re.M):
        ports.append((direction, int(width) + 1 if width else 1, port))
    if not ports:
        raise SystemExit("%s: no ports found on %s" % (netlist, name))
    return name, ports


def testbench(name, ports):
    lines = ["`timescale 1ps/1ps", "module tb_netlist_reset;"]
    for direction, width, port in ports:
        kind = "reg" if direction == "input" else "wire"
        lines.append("  %s [%d:0] %s;" % (kind, width - 1, port))
    lines.append("  integer unknown;")
    lines.append("  integer data_unknown;")
    lines.append("  %s u_dut (" % name)
    lines.append(",\n".join("    .%s (%s)" % (p, p) for _, _, p in ports))
    lines.append("  );")
    clocks = [p for d, _, p in ports if d == "input" and p in CLOCK_HALF_PS]
    if "core_clk" not in clocks:
        raise SystemExit("%s: no core_clk input" % name)
    for clock in clocks:
        lines.append("  initial begin %s = '0; forever #%d %s = ~%s; end"
                     % (clock, CLOCK_HALF_PS[clock], clock, clock))
    lines.append("  initial begin")
    for direction, width, port in ports:
        if direction == "input" and port not in CLOCK_HALF_PS:
            lines.append("    %s = '0;" % port)
    lines.append("    repeat (%d) @(posedge core_clk);" % RESET_CYCLES)
    for direction, width, port in ports:
        if direction == "input" and port.endswith("rst_n"):
            lines.append("    %s = '1;" % port)
    lines.append("    repeat (%d) @(posedge core_clk);" % RUN_CYCLES)
    lines.append("    unknown = 0;")
    lines.append("    data_unknown = 0;")
    for direction, width, port in ports:
        if direction != "output":
            continue
        counter = "unknown" if is_control(width, port) else "data_unknown"
        lines.append("    for (int i = 0; i < %d; i++) if (%s[i] !== 1'b0 && %s[i] !== 1'b1) begin"
                     % (width, port, port))
        lines.append("      %s++;" % counter)
        lines.append("      if (%s <= 40) $display(\"unknown %s: %s[%%0d]\", i);"
                     % (counter, "control" if counter == "unknown" else "data", port))
        lines.append("    end")
    control = sum(w for d, w, p in ports if d == "output" and is_control(w, p))
    data = sum(w for d, w, p in ports if d == "output" and not is_control(w, p))
    lines.append("    $display(\"%s: %%0d of %d control output bits unknown after reset\", unknown);"
                 % (name, control))
    lines.append("    $display(\"%s: %%0d of %d data output bits unknown after reset\", data_unknown);"
                 % (name, data))
    lines.append("    if (unknown == 0) $display(\"PASS\"); else $display(\"FAIL\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--work", required=True)
    parser.add_argument("--top", help="top module, where the netlist marks none")
    parser.add_argument("--models", nargs="*", default=None,
                        help="RAM models (default: the macro models of rtl/common/asap7)")
    parser.add_argument("--ports", help="file to read the top's ports from (default: the netlist)")
    parser.add_argument("--sources", nargs="*", default=[],
                        help="further sources, such as the RTL of a top level over unit netlists")
    parser.add_argument("--define", nargs="*", default=[])
    parser.add_argument("--tree", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    args = parser.parse_args()
    flow = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
    cells = sorted(glob.glob(os.path.join(flow, "platforms/asap7/verilog/stdcell/*RVT*.v")))
    cells.append(os.path.join(flow, "platforms/asap7/verilog/stdcell/empty.v"))
    macros = args.models
    if macros is None:
        macros = sorted(glob.glob(os.path.join(args.tree, "rtl/common/asap7/*.sv")))
    name, ports = top_ports(args.ports or args.netlist, args.top)
    os.makedirs(args.work, exist_ok=True)
    bench = os.path.join(args.work, "tb_netlist_reset.sv")
    with open(bench, "w") as handle:
        handle.write(testbench(name, ports))
    binary = os.path.join(args.work, "tb_netlist_reset.vvp")
    compile_cmd = (["iverilog", "-g2012", "-gno-specify", "-o", binary, "-s", "tb_netlist_reset"]
                   + ["-D%s" % define for define in args.define]
                   + args.sources + [bench, args.netlist] + cells + macros)
    result = subprocess.run(compile_cmd, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit("%s: netlist did not compile" % name)
    result = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or "PASS" not in lines or "FAIL" in lines:
        raise SystemExit("%s: FAIL" % name)


if __name__ == "__main__":
    main()
