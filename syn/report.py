#!/usr/bin/env python3
"""Synthesis summary of qd_top per unit and per corner."""

import argparse
import re
import sys

UNITS = ["sample", "comp", "dpwm", "regs", "telem", "fault", "seq", "transient", "phase",
         "matrix", "offset"]
PERIOD_PS = 2083.0
NEAR_LIMIT_PS = 0.1 * PERIOD_PS
NUMBER = r"[\d.]+(?:[eE][+-]?\d+)?"


class ReportError(Exception):
    pass


def liberty_lines(liberty_path):
    """Yield each line of a liberty file with the name of the cell it belongs to."""
    cell = None
    with open(liberty_path) as handle:
        for line in handle:
            match = re.match(r"\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
            elif cell:
                yield cell, line


def sequential_cells(liberty_path):
    """Return the flop and latch cell names of a liberty file."""
    flops = set()
    latches = set()
    for cell, line in liberty_lines(liberty_path):
        if re.match(r"\s*ff\s*\(", line):
            flops.add(cell)
        elif re.match(r"\s*latch\s*\(", line):
            latches.add(cell)
    if not flops:
        raise ReportError(f"no flop cells found in {liberty_path}")
    return flops, latches


def macro_area_of(liberty_path):
    """Return the area of each cell in a macro liberty file."""
    areas = {}
    for cell, line in liberty_lines(liberty_path):
        match = re.match(r"\s*area\s*:\s*([\d.]+)", line)
        if match:
            areas[cell] = float(match.group(1))
    if not areas:
        raise ReportError(f"no cell area found in {liberty_path}")
    return areas


def parse_stat(path):
    """Split a Yosys stat report into per-module cell tables."""
    modules = {}
    hierarchy = None
    name = None
    with open(path) as handle:
        for line in handle:
            header = re.match(r"=== (.+) ===", line.strip())
            if header:
                name = header.group(1)
                if name == "design hierarchy":
                    hierarchy = {"types": {}, "cells": None, "area": None}
                    name = None
                else:
                    modules[name] = {"types": {}, "cells": None, "area": None,
                                     "sequential_area": None}
                continue
            target = modules.get(name) if name else hierarchy
            if target is None:
                continue
            cells = re.match(rf"\s*(\d+)\s+({NUMBER}|-)\s+cells$", line)
            if cells:
                target["cells"] = int(cells.group(1))
                continue
            cell_type = re.match(rf"\s*(\d+)\s+({NUMBER}|-)\s{{3}}(\S+)$", line)
            if cell_type:
                area = None if cell_type.group(2) == "-" else float(cell_type.group(2))
                target["types"][cell_type.group(3)] = (int(cell_type.group(1)), area)
                continue
            area = re.match(r"\s*Chip area for (?:top )?module '\\?(.+)': ([\d.]+)", line)
            if area:
                target["area"] = float(area.group(2))
                continue
            sequential = re.match(r"\s*of which used for sequential elements: ([\d.]+)", line)
            if sequential and name:
                target["sequential_area"] = float(sequential.group(1))
    if hierarchy is None or hierarchy["cells"] is None or hierarchy["area"] is None:
        raise ReportError(f"{path}: design hierarchy section missing or unparsed")
    return modules, hierarchy


def unit_module(modules, unit):
    """Find the module that Yosys kept for one unit instance."""
    names = [name for name in modules if name.startswith(f"qd_{unit}$qd_top.u_{unit}")]
    if len(names) != 1:
        raise ReportError(f"unit qd_{unit}: expected one kept module, found {names}")
    module = modules[names[0]]
    if module["cells"] is None or module["area"] is None or module["sequential_area"] is None:
        raise ReportError(f"unit qd_{unit}: cell count or area unparsed")
    return module


def parse_sta(path, corner):
    """Read the qd- summary lines that syn/sta.tcl prints."""
    design = None
    paths = {}
    near = {}
    ended = False
    with open(path) as handle:
        for line in handle:
            match = re.match(r"qd-design setup (\S+) hold (\S+) tns (\S+) violations (\d+)", line)
            if match:
                design = {"setup": float(match.group(1)), "hold": float(match.group(2)),
                          "tns": float(match.group(3)), "violations": int(match.group(4))}
                continue
            match = re.match(r"qd-path (\S+) slack (\S+) from (\S+) (\S+) to (\S+) (\S+) pins (\d+)",
                             line)
            if match:
                paths[match.group(1)] = {"slack": float(match.group(2)),
                                         "from_unit": match.group(3), "start": match.group(4),
                                         "end": match.group(6), "pins": int(match.group(7))}
                continue
            match = re.match(r"qd-near (\S+) endpoints (\d+)", line)
            if match:
                near[match.group(1)] = int(match.group(2))
                continue
            if line.strip() == f"qd-end {corner}":
                ended = True
    if not ended:
        raise ReportError(f"{path}: timing run of corner {corner} did not finish")
    if design is None:
        raise ReportError(f"{path}: whole-design slack missing")
    return design, paths, near


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="Yosys stat report of the flow")
    parser.add_argument("--seq-lib", required=True, help="sequential cell liberty file")
    parser.add_argument("--macro-lib", action="append", default=[],
                        help="liberty file of a macro, once per macro")
    parser.add_argument("--sta-ss", required=True, help="OpenSTA log at the slow corner")
    parser.add_argument("--sta-ff", required=True, help="OpenSTA log at the fast corner")
    args = parser.parse_args()

    flops, latches = sequential_cells(args.seq_lib)
    macro_areas = {}
    for path in args.macro_lib:
        macro_areas.update(macro_area_of(path))
    modules, hierarchy = parse_stat(args.stat)
    design_ss, paths, near = parse_sta(args.sta_ss, "SS")
    design_ff, _, _ = parse_sta(args.sta_ff, "FF")

    # Count cells, flops and macros per unit
    rows = []
    macros = []
    for unit in UNITS + ["top"]:
        name = "qd_top" if unit == "top" else f"qd_{unit}"
        if unit == "top":
            module = modules.get("qd_top")
            if module is None or module["cells"] is None or module["area"] is None:
                raise ReportError("module qd_top missing or unparsed")
        else:
            module = unit_module(modules, unit)
        cells = 0
        flop_count = 0
        latch_count = 0
        macro_area = 0.0
        for cell_type, (count, _) in module["types"].items():
            if cell_type.startswith("fakeram"):
                if cell_type not in macro_areas:
                    raise ReportError(f"{name}: no liberty area for macro {cell_type}")
                macros.append((name, cell_type, count, macro_areas[cell_type]))
                macro_area += count * macro_areas[cell_type]
                continue
            if cell_type.startswith("qd_"):
                continue
            cells += count
            if cell_type in flops:
                flop_count += count
            elif cell_type in latches:
                latch_count += count
        counted = sum(count for cell_type, (count, _) in module["types"].items()
                      if not cell_type.startswith("qd_"))
        if counted != module["cells"]:
            raise ReportError(f"{name}: cell types add up to {counted}, report says "
                              f"{module['cells']}")
        area = module["area"] - macro_area
        if name not in paths:
            raise ReportError(f"{name}: worst setup path missing from the slow-corner log")
        if name not in near:
            raise ReportError(f"{name}: near-limit endpoint count missing")
        rows.append((name, cells, flop_count, latch_count, area, macro_area,
                     module["sequential_area"], paths[name], near[name]))

    # Check the units against the design total
    total_cells = sum(row[1] for row in rows) + sum(macro[2] for macro in macros)
    if total_cells != hierarchy["cells"]:
        raise ReportError(f"unit cells add up to {total_cells}, design total "
                          f"{hierarchy['cells']}")
    total_area = sum(row[4] + row[5] for row in rows)
    if abs(total_area - hierarchy["area"]) > 0.01 * hierarchy["area"]:
        raise ReportError(f"unit areas add up to {total_area:.1f} um2, design total "
                          f"{hierarchy['area']:.1f} um2")

    print("synth: standard cells per unit, worst setup path ending in the unit at SS")
    print(f"{'unit':<14}{'cells':>8}{'flops':>8}{'latches':>8}{'area um2':>10}{'flop um2':>10}"
          f"{'slack ps':>10}{'near':>6}  start")
    for name, cells, flop_count, latch_count, area, _, flop_area, path, near_count in rows:
        label = "qd_top glue" if name == "qd_top" else name
        print(f"{label:<14}{cells:>8}{flop_count:>8}{latch_count:>8}{area:>10.1f}"
              f"{flop_area:>10.1f}{path['slack']:>10.1f}{near_count:>6}  {path['from_unit']}")
    print(f"{'total':<14}{sum(row[1] for row in rows):>8}{sum(row[2] for row in rows):>8}"
          f"{sum(row[3] for row in rows):>8}{sum(row[4] for row in rows):>10.1f}"
          f"{sum(row[6] for row in rows):>10.1f}")
    print(f"synth: near counts endpoints with setup slack below {NEAR_LIMIT_PS:.1f} ps")
    print("synth: macros")
    for unit, cell_type, count, cell_area in macros:
        print(f"  {unit}: {count} x {cell_type}, {count * cell_area:.1f} um2")
    print(f"synth: design total {hierarchy['cells']} cells with macros, "
          f"{hierarchy['area']:.1f} um2")

    print("synth: worst setup path per unit at SS")
    for row in rows:
        path = row[7]
        print(f"  {row[0]}: {path['slack']:.1f} ps, {path['pins']} pins, {path['start']} -> "
              f"{path['end']}")

    failed = False
    for corner, design in (("SS", design_ss), ("FF", design_ff)):
        print(f"synth: corner {corner} setup slack {design['setup']:.1f} ps, hold slack "
              f"{design['hold']:.1f} ps (ideal clock), setup TNS {design['tns']:.1f} ps, "
              f"{design['violations']} setup violations")
        if design["setup"] < 0:
            print(f"FAIL synth setup at {corner}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError) as error:
        print(f"FAIL synth report: {error}")
        sys.exit(1)
