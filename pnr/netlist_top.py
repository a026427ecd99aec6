#!/usr/bin/env python3
# =============================================================================
# netlist_top.py : switch top level over synthesized unit netlists
# =============================================================================
"""Writes the sources of a switch whose units are their synthesized netlists.
The top level (arn_switch and its reset synchronizer) stays RTL. Each unit
netlist is renamed to UNIT_netlist, and a module of the unit's own name,
with its parameters, instantiates it, so arn_switch needs no change. Where
a unit was synthesized for each value of PORT, the module picks the netlist
of its PORT. The RAM models of every unit are merged, one module a size."""

import argparse
import glob
import os
import re
import sys

# units of arn_switch, with the parameters they take there
UNITS = {
    "arn_port_mac": ["PORT"],
    "arn_egress_scheduler": ["PORT"],
    "arn_time_base": [],
    "arn_forward": [],
    "arn_psfp": [],
    "arn_buffer_manager": [],
    "arn_frer": [],
    "arn_queue_manager": [],
    "arn_egress_editor": [],
    "arn_mgmt": [],
}

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):0\]\s+)?(\\?\S+)\s*;", re.M)


def module_span(text, name, path):
    match = re.search(r"^module\s+%s\s*\(" % re.escape(name), text, re.M)
    if not match:
        raise SystemExit("%s: no module %s" % (path, name))
    end = text.index("endmodule", match.end())
    return match, end


def read_netlist(path, unit, new_name):
    text = open(path).read()
    modules = re.findall(r"^module\s+(\S+?)\s*\(", text, re.M)
    if modules != [unit]:
        raise SystemExit("%s: expected only module %s, found %s" % (path, unit, " ".join(modules)))
    match, end = module_span(text, unit, path)
    ports = []
    for direction, msb, port in PORT_DECL.findall(text[match.end():end]):
        if port.startswith("\\"):
            raise SystemExit("%s: escaped port name %s" % (path, port))
        ports.append((direction, int(msb) + 1 if msb else 1, port))
    if not ports:
        raise SystemExit("%s: no ports on %s" % (path, unit))
    renamed = text[:match.start()] + "module %s(" % new_name + text[match.end():]
    return renamed, ports


def unit_shim(unit, params, variants, ports):
    lines = ["module %s" % unit]
    if params:
        lines.append("#(")
        lines.append(",\n".join("  parameter int %s = 0" % p for p in params))
        lines.append(")")
    lines.append("(")
    declarations = []
    for direction, width, port in ports:
        vector = "[%d:0] " % (width - 1) if width > 1 else ""
        declarations.append("  %-6s logic %s%s" % (direction, vector, port))
    lines.append(",\n".join(declarations))
    lines.append(");")

    def instance(name, indent):
        text = ["%s%s u_netlist (" % (indent, name)]
        text.append(",\n".join("%s  .%s (%s)" % (indent, p, p) for _, _, p in ports))
        text.append("%s);" % indent)
        return text

    if len(variants) == 1:
        lines += instance(variants[0][1], "  ")
    else:
        keyword = "if"
        for value, name in variants:
            lines.append("  %s (PORT == %d) begin : g_port_%d" % (keyword, value, value))
            lines += instance(name, "    ")
            lines.append("  end")
            keyword = "else if"
        lines.append("  else begin : g_missing")
        lines.append("    initial $fatal(1, \"%s: no netlist for PORT %%0d\", PORT);" % unit)
        lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def ram_modules(paths):
    found = {}
    for path in paths:
        text = open(path).read()
        for match in re.finditer(r"^module\s+(\S+)\s*\(.*?^endmodule\s*$", text, re.M | re.S):
            name, body = match.group(1), match.group(0)
            if name in found and found[name] != body:
                raise SystemExit("%s: model %s differs from an earlier one" % (path, name))
            found[name] = body
    return [found[name] for name in sorted(found)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, help="unit results of syn/synth.sh")
    parser.add_argument("--ports", default=None,
                        help="folder of arn_port_mac netlists per PORT (arn_port_mac.N/netlist.v)")
    parser.add_argument("--num-ports", type=int, required=True)
    parser.add_argument("--flat", default=None,
                        help="folder of flattened netlists (UNIT.v, arn_port_mac.N.v) to use instead")
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", default="units.v", help="name of the netlist file written")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    netlists = []
    shims = []
    ram_files = []
    for unit, params in UNITS.items():
        folder = os.path.join(args.synth, unit)
        path = os.path.join(folder, "netlist.v")
        if not os.path.isfile(path):
            raise SystemExit("%s: missing (run make synth-small)" % path)
        sources = [(0, path, folder)]
        if unit == "arn_port_mac":
            for port in range(1, args.num_ports):
                variant = os.path.join(args.ports or "", "%s.%d" % (unit, port))
                variant_path = os.path.join(variant, "netlist.v")
                if not args.ports or not os.path.isfile(variant_path):
                    raise SystemExit("%s: missing" % variant_path)
                sources.append((port, variant_path, variant))
        variants = []
        unit_ports = None
        for value, source, source_folder in sources:
            name = "%s_netlist" % unit if len(sources) == 1 else "%s_port%d_netlist" % (unit, value)
            if args.flat:
                source = os.path.join(args.flat, os.path.basename(source_folder) + ".v")
            text, ports = read_netlist(source, unit, name)
            if unit_ports is not None and ports != unit_ports:
                raise SystemExit("%s: ports differ from the PORT=0 netlist" % source)
            unit_ports = ports
            netlists.append(text)
            variants.append((value, name))
            ram_file = os.path.join(source_folder, "ram_sim.v")
            if os.path.isfile(ram_file):
                ram_files.append(ram_file)
        shims.append(unit_shim(unit, params, variants, unit_ports))
        print("%-22s %d netlist(s), %d ports" % (unit, len(variants), len(unit_ports)))

    with open(os.path.join(args.out, args.units), "w") as handle:
        handle.write("\n".join(netlists))
    with open(os.path.join(args.out, "shims.sv"), "w") as handle:
        handle.write("\n".join(shims))
    with open(os.path.join(args.out, "ram_models.v"), "w") as handle:
        handle.write("\n".join(ram_modules(ram_files)))


if __name__ == "__main__":
    main()
