#!/usr/bin/env python3
"""Cells per unit from the hierarchical synthesis statistics."""

import re
import sys

TOP = "gsl_top"
MACRO = "fakeregfile_128x64"

# Units in table order, each with the modules instantiated by the top level
UNITS = [
    ("lane (5)", ["gsl_lane"]),
    ("ml", ["gsl_ml_tx", "gsl_ml_rx"]),
    ("framer", ["gsl_framer"]),
    ("deframer", ["gsl_deframer"]),
    ("retry_tx", ["gsl_retry_tx"]),
    ("retry_rx", ["gsl_retry_rx"]),
    ("link_ctrl", ["gsl_link_ctrl"]),
    ("mac", ["gsl_mac"]),
    ("vc (tx and rx banks)", ["gsl_vc_tx_bank", "gsl_vc_rx_bank"]),
    ("bc without filter", ["gsl_bc"]),
    ("regs and stats", ["gsl_regs"]),
    ("sent-frame counting", ["gsl_tx_count"]),
]
FILTER_UNIT = "bc filter"
FILTER_MODULE = "gsl_bc_filter"

NUMBER = r"[0-9.eE+-]+"
COUNT_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}|-)\s+(.+?)\s*$")
SECTION_LINE = re.compile(r"^=== (.+) ===$")
ITEM_NAMES = {
    "wires",
    "wire bits",
    "public wires",
    "public wire bits",
    "ports",
    "port bits",
    "memories",
    "memory bits",
    "processes",
}


def fail(message):
    print(f"synth_cells: FAIL {message}")
    sys.exit(1)


def parse(path):
    try:
        lines = open(path, encoding="utf-8", errors="replace").read().splitlines()
    except OSError as error:
        fail(f"no synthesis report ({error})")

    modules = {}
    section = None
    in_submodules = False
    for line in lines:
        match = SECTION_LINE.match(line.strip())
        if match:
            section = match.group(1)
            in_submodules = False
            if section != "design hierarchy":
                modules[section] = {"cells": None, "area": None, "macros": 0, "subs": {}}
            continue

        # Skip the preamble, the hierarchy summary and the table decoration
        if section is None or section == "design hierarchy":
            continue
        text = line.strip()
        if not text or text.startswith("+--") or text.startswith("|"):
            continue
        if text.startswith("Chip area for module") or text.startswith("of which used for"):
            continue

        # Parse one count line of a module
        match = COUNT_LINE.match(line)
        if not match:
            fail(f"unparsed line in {section}: {line}")
        count, area, name = int(match.group(1)), match.group(2), match.group(3)
        module = modules[section]
        if name in ITEM_NAMES:
            continue
        if name == "cells":
            module["cells"] = count
            module["area"] = float(area)
        elif name == "submodules":
            in_submodules = True
        elif in_submodules:
            module["subs"][name] = count
        elif name == MACRO:
            module["macros"] += count

    if TOP not in modules:
        fail(f"report has no {TOP} section")
    for name, module in modules.items():
        if module["cells"] is None:
            fail(f"module {name} has no cell count")
        for sub in module["subs"]:
            if sub not in modules:
                fail(f"module {name} instantiates {sub}, which has no section")
    return modules


def totals(modules, name, cache):
    """Cells, area and macros of one module with everything below it."""
    if name in cache:
        return cache[name]
    module = modules[name]
    cells = module["cells"] - module["macros"]
    area = module["area"]
    macros = module["macros"]
    for sub, count in module["subs"].items():
        sub_cells, sub_area, sub_macros = totals(modules, sub, cache)
        cells += count * sub_cells
        area += count * sub_area
        macros += count * sub_macros
    cache[name] = (cells, area, macros)
    return cache[name]


def base_name(module):
    return module.split("$", 1)[0]


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_cells.py synth_stat.txt")
    print(f"synth_cells: reading {sys.argv[1]}")
    modules = parse(sys.argv[1])
    cache = {}
    top = modules[TOP]

    # Sort the children of the top level into units
    rows = {unit: [0, 0.0, 0] for unit, _ in UNITS}
    rows[FILTER_UNIT] = [0, 0.0, 0]
    unit_of = {module: unit for unit, names in UNITS for module in names}
    for sub, count in top["subs"].items():
        unit = unit_of.get(base_name(sub))
        if unit is None:
            fail(f"top-level instance of {sub} belongs to no unit")
        cells, area, macros = totals(modules, sub, cache)
        for index, value in enumerate((cells, area, macros)):
            rows[unit][index] += count * value

        # Split the filter out of the broadcast unit
        if base_name(sub) == "gsl_bc":
            filters = [name for name in modules[sub]["subs"] if base_name(name) == FILTER_MODULE]
            if len(filters) != 1:
                fail(f"{sub} does not hold exactly one {FILTER_MODULE}")
            filter_totals = totals(modules, filters[0], cache)
            for index, value in enumerate(filter_totals):
                rows[unit][index] -= count * value
                rows[FILTER_UNIT][index] += count * value

    # Leave the top level's own cells as glue
    all_cells, all_area, all_macros = totals(modules, TOP, cache)
    glue_cells = all_cells - sum(row[0] for row in rows.values())
    glue_area = all_area - sum(row[1] for row in rows.values())

    # Print the table
    print("| Unit | Standard cells | Area um2 (cells and macros) | Register-file macros |")
    print("|---|---|---|---|")
    for unit in [unit for unit, _ in UNITS[:10]] + [FILTER_UNIT] + [unit for unit, _ in UNITS[10:]]:
        cells, area, macros = rows[unit]
        print(f"| {unit} | {cells} | {area:.0f} | {macros} |")
    print(f"| top-level glue | {glue_cells} | {glue_area:.0f} | 0 |")
    print(f"| macros | {all_macros} | | {all_macros} |")
    print(f"| total | {all_cells + all_macros} | {all_area:.0f} | {all_macros} |")
    print("synth_cells: PASS")


if __name__ == "__main__":
    main()
