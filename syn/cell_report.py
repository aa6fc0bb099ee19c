#!/usr/bin/env python3
# ============================================================================
# cell_report.py : cells per unit from the flow's synthesis statistics
# ============================================================================

import argparse
import re
import sys

SLICE = "alc_slice"
SHARED_UNITS = ("alc_csr", "alc_jobq", "alc_dma")
MACRO_PATTERN = re.compile(r"^fake(ram|regfile)")

HEADER_LINE = re.compile(r"^\s+(\+-+|\|).*$")
COUNT_LINE = re.compile(r"^\s+(\d+|-)\s+(\S+)\s+(wires|wire bits|public wires|public wire bits|"
                        r"ports|port bits|memories|memory bits|processes|cells|submodules)$")
ITEM_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s{2,}(\S+)$")
AREA_LINE = re.compile(r"^\s+Chip area for (top )?module '\\?(.+)': [0-9.]+$")
UNKNOWN_AREA_LINE = re.compile(r"^\s+Area for cell type \\?(\S+) is unknown!$")
SEQUENTIAL_LINE = re.compile(r"^\s+of which used for sequential elements: .*$")
TREE_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")


class ReportError(Exception):
    pass


def base_name(module):
    return module.split("$")[0]


# ----------------------------------------------------------------------------
# Parse one synth_stat.txt
# ----------------------------------------------------------------------------

def parse_stat(path):
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}")

    modules = {}
    hierarchy_total = {}
    unknown_area = set()
    module = None
    group = None
    state = "preamble"
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        title = re.match(r"^=== (.+) ===$", line)
        if title:
            name = title.group(1)
            if name == "design hierarchy":
                state = "hierarchy"
                module = None
                continue
            if name in modules:
                raise ReportError(f"{where}: module {name} listed twice")
            module = name
            modules[module] = {"cells": 0, "area": False, "types": {}, "children": {}}
            state = "module"
            group = None
            continue

        if state == "preamble" or not line.strip():
            continue

        unknown = UNKNOWN_AREA_LINE.match(line)
        if unknown and state in ("module", "hierarchy"):
            unknown_area.add(unknown.group(1))
            continue

        if state == "module":
            if HEADER_LINE.match(line) or SEQUENTIAL_LINE.match(line):
                continue
            area = AREA_LINE.match(line)
            if area:
                if area.group(2) != module:
                    raise ReportError(f"{where}: area line of {area.group(2)} inside {module}")
                modules[module]["area"] = True
                continue
            count = COUNT_LINE.match(line)
            if count:
                group = count.group(3)
                if group == "cells":
                    modules[module]["cells"] = int(count.group(1))
                continue
            item = ITEM_LINE.match(line)
            if item and group in ("cells", "submodules"):
                key = "types" if group == "cells" else "children"
                modules[module][key][item.group(3)] = int(item.group(1))
                continue
            raise ReportError(f"{where}: cannot parse '{line.strip()}'")

        # The first tree line names the top, and the cells line gives its
        # total including submodules.
        if state == "hierarchy":
            if HEADER_LINE.match(line) or SEQUENTIAL_LINE.match(line):
                continue
            count = COUNT_LINE.match(line)
            if count:
                group = count.group(3)
                if group == "cells":
                    hierarchy_total["cells"] = int(count.group(1))
                continue
            area = AREA_LINE.match(line)
            if area:
                hierarchy_total.setdefault("top", area.group(2))
                continue
            tree = TREE_LINE.match(line)
            if tree:
                hierarchy_total.setdefault("top", tree.group(3))
                continue
            raise ReportError(f"{where}: cannot parse '{line.strip()}'")

    if not modules:
        raise ReportError(f"{path}: no module section")
    if state != "hierarchy" or "cells" not in hierarchy_total:
        raise ReportError(f"{path}: no design hierarchy section with a cell total")
    # A module without cells of its own has no cells line, so its section
    # counts as complete once the area line closes it.
    for name, record in modules.items():
        if not record["area"]:
            raise ReportError(f"{path}: module {name} has no area line")
    hierarchy_total["unknown_area"] = unknown_area
    return modules, hierarchy_total


# ----------------------------------------------------------------------------
# Hierarchical counts
# ----------------------------------------------------------------------------

class Design:
    def __init__(self, modules, blackbox_cells=None):
        self.modules = modules
        self.blackbox_cells = blackbox_cells or {}

    def own(self, module):
        return self.modules[module]["cells"]

    # A black box is listed as a cell or as a submodule without a section,
    # depending on how the netlist was read.
    def blackboxes(self, module):
        found = {}
        for cell, count in self.modules[module]["types"].items():
            if cell in self.blackbox_cells:
                found[cell] = found.get(cell, 0) + count
        for child, count in self.modules[module]["children"].items():
            if child not in self.modules:
                if child not in self.blackbox_cells:
                    raise ReportError(f"submodule {child} of {module} has no section")
                found[child] = found.get(child, 0) + count
        return found

    def hier(self, module):
        total = self.own(module)
        for child, count in self.modules[module]["children"].items():
            if child in self.modules:
                total += count * self.hier(child)
        for cell, count in self.blackboxes(module).items():
            listed = self.modules[module]["types"].get(cell, 0)
            total += count * self.blackbox_cells[cell] - listed
        return total

    def macros(self, module):
        total = sum(count for cell, count in self.modules[module]["types"].items()
                    if MACRO_PATTERN.match(cell))
        for child, count in self.modules[module]["children"].items():
            if child in self.modules:
                total += count * self.macros(child)
        return total

    def instances(self, top):
        found = {}

        def walk(module, weight):
            found[module] = found.get(module, 0) + weight
            for child, count in self.modules[module]["children"].items():
                if child in self.modules:
                    walk(child, weight * count)

        walk(top, 1)
        return found

    def blackbox_instances(self, top, cell):
        return sum(weight * self.blackboxes(module).get(cell, 0)
                   for module, weight in self.instances(top).items())


def top_name(modules):
    children = {child for record in modules.values() for child in record["children"]}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        raise ReportError(f"expected one top module, found {tops}")
    return tops[0]


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------

def rule(out):
    print("-" * 78, file=out)


def unit_table(out, design, top, title):
    units = {}
    for module, count in design.instances(top).items():
        unit = base_name(module)
        record = units.setdefault(unit, {"instances": 0, "own": 0, "hier": 0})
        record["instances"] += count
        record["own"] += count * design.own(module)
        record["hier"] += count * design.hier(module)
    print("", file=out)
    print(title, file=out)
    rule(out)
    print(f"{'unit':<22} {'instances':>9} {'own':>10} {'own/inst':>10} {'hier':>10} {'hier/inst':>10}",
          file=out)
    rule(out)
    for unit in sorted(units, key=lambda name: -units[name]["own"]):
        record = units[unit]
        print(f"{unit:<22} {record['instances']:>9} {record['own']:>10,} "
              f"{record['own'] // record['instances']:>10,} {record['hier']:>10,} "
              f"{record['hier'] // record['instances']:>10,}", file=out)
    rule(out)


def check_total(design, top, hierarchy_total, path):
    counted = design.hier(top)
    listed = hierarchy_total["cells"]
    if hierarchy_total.get("top") != top:
        raise ReportError(f"{path}: design hierarchy is of {hierarchy_total.get('top')}, not {top}")

    # The report counts each black box as one cell.
    for cell, cells in design.blackbox_cells.items():
        listed += design.blackbox_instances(top, cell) * (cells - 1)
    if counted != listed:
        raise ReportError(f"{path}: {top} sums to {counted} cells but the report lists {listed}")
    return counted


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat", help="synth_stat.txt of the design")
    parser.add_argument("--slice-stat", help="synth_stat.txt of alc_slice synthesized as its own top")
    args = parser.parse_args()

    out = sys.stdout
    modules, hierarchy_total = parse_stat(args.stat)
    top = top_name(modules)

    blackbox_cells = {}
    slice_design = None
    if args.slice_stat:
        slice_modules, slice_hierarchy = parse_stat(args.slice_stat)
        slice_top = top_name(slice_modules)
        if slice_top != SLICE:
            raise ReportError(f"{args.slice_stat}: top is {slice_top}, not {SLICE}")
        slice_design = Design(slice_modules)
        check_total(slice_design, SLICE, slice_hierarchy, args.slice_stat)
        blackbox_cells[SLICE] = slice_design.hier(SLICE)

    # Only a black box read in place of its own netlist may lack an area.
    unknown = hierarchy_total["unknown_area"] - set(blackbox_cells)
    if unknown:
        raise ReportError(f"{args.stat}: cells without area: {', '.join(sorted(unknown))}")

    design = Design(modules, blackbox_cells)
    total = check_total(design, top, hierarchy_total, args.stat)

    # Slices are either submodules or, when read as a black box, cells.
    slices = []
    for module, count in design.instances(top).items():
        if base_name(module) == SLICE:
            slices.append((module, count, design.hier(module), design.macros(module)))
    black_slices = design.blackbox_instances(top, SLICE) if blackbox_cells else 0

    macros = design.macros(top)
    if slice_design is not None:
        macros += black_slices * slice_design.macros(SLICE)

    print("summary", file=out)
    rule(out)
    print(f"{'design':<28} {top}", file=out)
    print(f"{'cells':<28} {total:>10,}", file=out)
    print(f"{'macros':<28} {macros:>10,}", file=out)
    rule(out)

    if top != SLICE:
        slice_cells = sum(count * cells for _, count, cells, _ in slices)
        slice_count = sum(count for _, count, _, _ in slices)
        if slice_design is not None:
            slice_cells += black_slices * slice_design.hier(SLICE)
            slice_count += black_slices
        if slice_count == 0:
            raise ReportError(f"{args.stat}: no {SLICE} instance under {top}")
        shared = total - slice_cells

        print("", file=out)
        print("slices and shared units", file=out)
        rule(out)
        for module, count, cells, slice_macros in slices:
            print(f"{module:<52} {cells:>10,} cells {slice_macros:>4} macros", file=out)
        if black_slices:
            print(f"{SLICE + ' (own netlist)':<52} {slice_design.hier(SLICE):>10,} cells "
                  f"{slice_design.macros(SLICE):>4} macros, {black_slices} instances", file=out)
        print(f"{'slice total':<28} {slice_cells:>10,}", file=out)
        print(f"{'slice mean':<28} {slice_cells // slice_count:>10,}", file=out)
        for child, count in sorted(modules[top]["children"].items()):
            if base_name(child) in SHARED_UNITS:
                print(f"{base_name(child):<28} {count * design.hier(child):>10,}", file=out)
        glue = shared - sum(count * design.hier(child)
                            for child, count in modules[top]["children"].items()
                            if base_name(child) in SHARED_UNITS)
        print(f"{'top glue':<28} {glue:>10,}", file=out)
        print(f"{'shared total':<28} {shared:>10,}", file=out)
        rule(out)

        unit_table(out, design, top, f"units of {top}")
        if slice_design is not None:
            unit_table(out, slice_design, SLICE, f"units of {SLICE}, one instance")
    else:
        unit_table(out, design, top, f"units of {top}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"cell_report: {error}", file=sys.stderr)
        sys.exit(1)
