#!/usr/bin/env python3
# =============================================================================
# synth_report.py : summary of one synthesis run
# =============================================================================
"""Summarize the reports that synth.tcl wrote into OUTDIR.

  synth_report.py OUTDIR LIBERTY...

Fails if a report or one of its sections is missing, if an array over 4,096
bits was built from flops, if a macro in use has more than one port, or if the
clock is missed by the layout estimate.
"""

import gzip
import os
import re
import sys

FLOP_ARRAY_BITS = 4096
CLEAN_NAME = re.compile(r"\$_[A-Z0-9_]+_|/(CLK|D|QN?|[A-Za-z_]+(\[\d+\])?)$")


def fail(message):
    sys.exit("synth_report.py: " + message)


def read(out, name):
    path = os.path.join(out, name)
    if not os.path.exists(path):
        fail("%s is missing" % path)
    with open(path) as handle:
        return handle.read()


def field(text, name, source):
    match = re.search(r"^%s\s+(-?[\d.]+)\s*$" % name, text, re.M)
    if not match:
        fail("no '%s' in %s" % (name, source))
    return float(match.group(1))


def unit(pin, top):
    """The unit path of a pin: its leading instance names, as u_cost.u_tqr."""
    name = CLEAN_NAME.sub("", pin).replace("/", ".")
    if "/" not in pin:
        return "(port)"
    if "." not in name:
        return top
    parts = []
    for part in name.split(".")[:-1]:
        if not re.match(r"(u|g)_", part):
            break
        parts.append(part)
    kept = [p for p in parts if p.startswith("u_")]
    return ".".join(kept) if kept else top


def macro_ports(libs):
    """Address buses of each macro cell in the Liberty files."""
    ports = {}
    for lib in libs:
        if lib.endswith(".gz") or not os.path.exists(lib):
            continue
        with open(lib) as handle:
            text = handle.read()
        for cell, body in re.findall(r"cell\s*\(\s*(\w+)\s*\)\s*\{(.*)", text, re.S):
            if "memory()" not in body and "memory ()" not in body:
                continue
            ports[cell] = len(re.findall(r"bus\s*\(\s*\w*addr\w*\s*\)", body))
    return ports


def liberty_cells(libs):
    """Area of each cell in the Liberty files, and whether it is a flip-flop."""
    cells = {}
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as handle:
            text = handle.read()
        for chunk in re.split(r"\n\s*cell\s*\(", text)[1:]:
            name = re.match(r"\s*\"?(\w+)\"?\s*\)", chunk)
            area = re.search(r"\barea\s*:\s*([\d.]+)", chunk)
            if name and area:
                cells[name.group(1)] = (float(area.group(1)),
                                        re.search(r"\bff\s*\(", chunk) is not None)
    return cells


def unit_table(netlist, top, cells):
    """Cells, flops and area of each instance of the top and of its children."""
    modules = {}
    name = None
    instance = re.compile(r"^\s*(\\?[\w$]+)\s+(?:#\(.*?\)\s*)?(\\\S+|[\w$\[\].]+)\s*\(")
    with open(netlist) as handle:
        for line in handle:
            start = re.match(r"^\s*module\s+(\\?\S+?)\s*[(;]", line)
            if start:
                name = start.group(1)
                modules[name] = {"cells": 0, "flops": 0, "area": 0.0, "children": []}
                continue
            if name is None or line.lstrip().startswith(("input", "output", "wire", "assign",
                                                        "inout", "reg", "endmodule", "//")):
                continue
            match = instance.match(line)
            if not match:
                continue
            kind, inst = match.group(1), match.group(2).lstrip("\\")
            if kind in cells:
                area, flop = cells[kind]
                modules[name]["cells"] += 1
                modules[name]["flops"] += flop
                modules[name]["area"] += area
            else:
                modules[name]["children"].append((kind, inst))
    if top not in modules:
        fail("no module %s in %s" % (top, netlist))
    if len(modules) == 1:
        return None

    totals = {}

    def total(module):
        if module not in totals:
            if module not in modules:
                fail("module %s is not in %s nor a library cell" % (module, netlist))
            entry = modules[module]
            sums = [entry["cells"], entry["flops"], entry["area"]]
            for kind, _ in entry["children"]:
                for index, value in enumerate(total(kind)):
                    sums[index] += value
            totals[module] = tuple(sums)
        return totals[module]

    rows = []
    for kind, inst in sorted(modules[top]["children"], key=lambda child: child[1]):
        rows.append((inst, total(kind)))
        for child_kind, child in sorted(modules[kind]["children"], key=lambda child: child[1]):
            rows.append(("  %s.%s" % (inst, child), total(child_kind)))
    entry = modules[top]
    rows.append(("%s glue" % top, (entry["cells"], entry["flops"], entry["area"])))
    rows.append(("total", total(top)))
    return rows


def main():
    if len(sys.argv) < 2:
        fail("usage: synth_report.py OUTDIR LIBERTY...")
    out, libs = sys.argv[1], sys.argv[2:]
    top = os.path.basename(os.path.normpath(out))
    results = read(out, "results.rpt")
    cells = field(results, "cells", "results.rpt")
    registers = field(results, "registers", "results.rpt")
    area = field(results, "area", "results.rpt")
    wns = field(results, "worst slack", "results.rpt")
    tns = field(results, "total negative slack", "results.rpt")

    # Layout estimate from the run log
    log = read(out, "synth.log")
    estimate = re.search(r"the clock of (\d+) ps is (met with|missed by) (\d+) ps", log)
    if not estimate:
        fail("no layout estimate line in synth.log")
    period = int(estimate.group(1))
    est_slack = int(estimate.group(3)) * (1 if estimate.group(2) == "met with" else -1)

    # Macros and flop arrays
    usage = read(out, "cells.rpt")
    ports = macro_ports(libs)
    macros = {}
    for count, _, cell in re.findall(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$", usage, re.M):
        if cell in ports:
            macros[cell] = macros.get(cell, 0) + int(count)
    if not ports:
        fail("no macro Liberty file among the libraries")
    multi = sorted(cell for cell in macros if ports[cell] != 1)
    memories = read(out, "memories.rpt")
    big = [line for line in memories.splitlines()
           if (m := re.search(r"= (\d+) bits", line)) and int(m.group(1)) > FLOP_ARRAY_BITS]

    # Ten worst paths before repair, endpoints of one register or bus taken together
    ends = read(out, "endpoints.rpt")
    groups = {}
    for end, slack, start in re.findall(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)", ends,
                                        re.M):
        key = (re.sub(r"\[\d+\]", "[*]", CLEAN_NAME.sub("", start)),
               re.sub(r"\[\d+\]", "[*]", CLEAN_NAME.sub("", end)))
        slack = float(slack)
        if key not in groups or slack < groups[key][0]:
            groups[key] = [slack, start, end, groups.get(key, [0, 0, 0, 0])[3] + 1]
        else:
            groups[key][3] += 1
    if not groups:
        fail("no endpoint in endpoints.rpt")
    worst = sorted(groups.values())[:10]

    # Latest paths by the layout estimate
    est = read(out, "estimate.rpt")
    est_paths = re.findall(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)$", est, re.M)
    if not est_paths:
        fail("no path in estimate.rpt")

    lines = []
    lines.append("Synthesis of %s for ASAP7 (RVT, SS corner), clock period %d ps" % (top, period))
    lines.append("")
    lines.append("%-44s %s" % ("cells", int(cells)))
    lines.append("%-44s %s" % ("registers", int(registers)))
    lines.append("%-44s %.1f" % ("area (um2, macros included)", area))
    lines.append("%-44s %d" % ("macros", sum(macros.values())))
    for cell in sorted(macros):
        lines.append("%-44s %d, %s" % ("  " + cell, macros[cell],
                                       "one port" if ports[cell] == 1 else
                                       "%d ports" % ports[cell]))
    lines.append("%-44s %s" % ("flop arrays over %d bits" % FLOP_ARRAY_BITS,
                               len(big) if big else "none"))
    lines.append("%-44s %d" % ("worst slack, layout estimate (ps)", est_slack))
    lines.append("%-44s %.1f" % ("worst slack, ideal clock, before repair (ps)", wns))
    lines.append("%-44s %.1f" % ("total negative slack, before repair (ps)", tns))
    # Cells, flops and area by unit, where the netlist keeps its hierarchy
    rows = unit_table(os.path.join(out, top + ".v"), top, liberty_cells(libs))
    if rows:
        lines.append("")
        lines.append("Cells, flops and area by unit. Macros count as cells. Logic is optimised")
        lines.append("across module borders and then grouped into modules, so cells near a border")
        lines.append("can be counted in the unit on either side:")
        lines.append("%-32s %9s %9s %11s" % ("unit", "cells", "flops", "area (um2)"))
        for unit_name, (count, flops, unit_area) in rows:
            lines.append("%-32s %9d %9d %11.1f" % (unit_name, count, flops, unit_area))
    lines.append("")
    lines.append("Latest paths by the layout estimate (each kind of path):")
    lines.append("%9s  %-40s %-40s %s" % ("slack", "start", "end", "units"))
    for start, end, slack in est_paths:
        lines.append("%9.1f  %-40s %-40s %s -> %s" % (float(slack), CLEAN_NAME.sub("", start),
                                                     CLEAN_NAME.sub("", end), unit(start, top),
                                                     unit(end, top)))
    lines.append("")
    lines.append("Ten worst paths, ideal clock, before repair (bits of one bus together):")
    lines.append("%9s  %-40s %-44s %5s  %s" % ("slack", "start", "end", "ends", "units"))
    for slack, start, end, count in worst:
        lines.append("%9.1f  %-40s %-44s %5d  %s -> %s" % (slack, CLEAN_NAME.sub("", start),
                                                          CLEAN_NAME.sub("", end), count,
                                                          unit(start, top), unit(end, top)))
    problems = ["flop array over %d bits: %s" % (FLOP_ARRAY_BITS, line.strip()) for line in big]
    problems += ["macro with more than one port: %s" % cell for cell in multi]
    if est_slack < 0:
        problems.append("the clock of %d ps is missed by %d ps by the layout estimate"
                        % (period, -est_slack))
    lines.append("")
    lines += ["FAIL: " + problem for problem in problems] or [
        "PASS: clock met by the layout estimate, no flop array over %d bits, %d one-port macros"
        % (FLOP_ARRAY_BITS, sum(macros.values()))]
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
