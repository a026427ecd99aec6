#!/usr/bin/env python3
# =============================================================================
# netlist_cells.py : ASAP7 cell models without timing, for Verilator
# =============================================================================
"""Copies the platform's combinational RVT cell models (AO, INVBUF, OA and
SIMPLE) with their timing removed: the specify blocks, the gates that only
form timing conditions and the time scale. The function of every cell is
kept as written, and the flop primitives that the files also define are
dropped. Yosys reads the result, which holds only gate primitives, to
flatten the unit netlists for Verilator. The sequential cells are built
from user-defined primitives, which Yosys does not read, and are modeled in
pnr/netlist_flops.v."""

import argparse
import glob
import os
import re


def strip_module(text):
    text = re.sub(r"^\s*specify\b.*?^\s*endspecify\s*$\n?", "", text, flags=re.M | re.S)

    # timing wires and gates, from the timing label to the end of the module
    text = re.sub(r"^\s*// Timing\s*$.*?(?=^endmodule)", "", text, flags=re.M | re.S)

    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    flow = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
    folder = os.path.join(flow, "platforms/asap7/verilog/stdcell")
    files = [os.path.join(folder, "asap7sc7p5t_%s_RVT_TT_201020.v" % kind)
             for kind in ("AO", "INVBUF", "OA", "SIMPLE")]
    output = []
    modules = 0
    for path in files:
        text = open(path).read()
        # the flop primitives, which the combinational cells never use
        text = re.sub(r"^primitive\b.*?^endprimitive\s*$", "", text, flags=re.M | re.S)
        text = re.sub(r"^\s*`timescale.*$", "", text, flags=re.M)
        parts = re.split(r"(^module\b.*?^endmodule\s*$)", text, flags=re.M | re.S)
        for index, part in enumerate(parts):
            if index % 2:
                part = strip_module(part)
                modules += 1
                if re.search(r"delayed_|specify|notifier|altos_", part):
                    raise SystemExit("%s: timing left in %s" % (path, part.split("(")[0]))
            output.append(part)
    with open(args.out, "w") as handle:
        handle.write("".join(output))
    print("%d cell models written to %s" % (modules, args.out))


if __name__ == "__main__":
    main()
