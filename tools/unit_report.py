#!/usr/bin/env python3
"""Cells, flip-flops and area of each kept unit from the synthesis report by module."""

import argparse
import re
import sys
from pathlib import Path

FLOP = re.compile(r"sg13g2_s?df")
SECTION = re.compile(r"^=== (.+?) ===\n(.*?)(?=^=== |\Z)", re.MULTILINE | re.DOTALL)
TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$", re.MULTILINE)
ROW = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", re.MULTILINE)
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
HIERARCHY = "design hierarchy"


class ReportError(Exception):
    pass


def parse_report(path):
    """Own cells, flip-flops, area, macros and submodules of each module."""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    modules = {}
    for name, body in SECTION.findall(path.read_text()):
        total = TOTAL.search(body)
        if not total:
            raise ReportError(f"no cell total for {name} in {path}")
        module = {"cells": int(total.group(1)), "area": float(total.group(2)), "flops": 0, "macros": {},
                  "submodules": {}}
        seen = 0
        for count, area, cell in ROW.findall(body):
            if cell == "cells":
                continue
            seen += int(count)
            if FLOP.match(cell):
                module["flops"] += int(count)
            elif not cell.startswith("sg13g2_"):
                module["macros"][cell] = (int(count), float(area))
        if seen != module["cells"]:
            raise ReportError(f"the cell rows of {name} add up to {seen}, not {module['cells']}")
        listing = False
        for text in body.splitlines():
            entry = SUBMODULE.match(text)
            if entry and entry.group(2) == "submodules":
                listing = True
            elif entry and listing:
                module["submodules"][entry.group(2)] = int(entry.group(1))
            else:
                listing = False
        modules[name] = module
    if HIERARCHY not in modules:
        raise ReportError(f"no design hierarchy total in {path}")
    return modules


def places(modules, top):
    """Number of instances of each module under the top."""
    counts = {}

    def visit(name, factor):
        if name not in modules:
            raise ReportError(f"no section for the kept module {name}")
        counts[name] = counts.get(name, 0) + factor
        for submodule, count in modules[name]["submodules"].items():
            visit(submodule, factor * count)

    visit(top, 1)
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--report", action="append", required=True,
                        help="LABEL=FOLDER of a synthesis run with cells_by_module.txt")
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", action="append", required=True, help="kept module to report")
    parser.add_argument("--absent", action="append", default=[],
                        help="LABEL:MODULE, a module that the RTL of that report does not have yet")
    args = parser.parse_args()
    name = args.name

    # Read every report and check that the modules add up to the whole design
    builds = []
    absent = set()
    try:
        for text in args.absent:
            if text.count(":") != 1:
                raise ReportError(f"--absent {text} is not LABEL:MODULE")
            absent.add(tuple(text.split(":")))
        for text in args.report:
            if text.count("=") != 1:
                raise ReportError(f"--report {text} is not LABEL=FOLDER")
            label, folder = text.split("=")
            modules = parse_report(Path(folder) / "cells_by_module.txt")
            counts = places(modules, args.top)
            for figure in ("cells", "flops"):
                summed = sum(modules[module][figure] * count for module, count in counts.items())
                if summed != modules[HIERARCHY][figure]:
                    raise ReportError(f"{label}: the modules hold {summed} {figure}, "
                                      f"the whole design {modules[HIERARCHY][figure]}")
            for module in args.module:
                if (label, module) in absent:
                    if module in modules:
                        raise ReportError(f"{label}: {module} is given as absent, but the report has it")
                elif module not in modules:
                    raise ReportError(f"{label}: {module} is not kept whole, so it has no figures")
            builds.append((label, modules, counts))
    except ReportError as error:
        print(f"{name}: FAIL ({error})")
        return 1

    # Print each unit, one copy of it, then the macros, the rest of the top and the whole
    def line(what, figures):
        parts = [f"{label} none" if cells is None else f"{label} {cells:,} cells, {flops:,} flip-flops, {area:,.0f} um2"
                 for label, cells, flops, area in figures]
        print(f"{name}: {what}: " + "; ".join(parts))

    for module in args.module:
        figures = []
        for label, modules, counts in builds:
            if module not in modules:
                figures.append((label, None, None, None))
                continue
            unit = modules[module]
            macro_cells = sum(count for count, _ in unit["macros"].values())
            macro_area = sum(area for _, area in unit["macros"].values())
            figures.append((label, unit["cells"] - macro_cells, unit["flops"], unit["area"] - macro_area))
        numbers = sorted({counts[module] for _, _, counts in builds if module in counts})
        if numbers != [1]:
            line(f"{module} (one of {' or '.join(map(str, numbers))} instances)", figures)
        else:
            line(module, figures)

    for label, modules, _ in builds:
        for module, unit in modules.items():
            if module == HIERARCHY:
                continue
            for macro, (count, area) in unit["macros"].items():
                instances = "instance" if count == 1 else "instances"
                print(f"{name}: {label}: macro {macro} in {module}: {count} {instances}, {area:,.0f} um2")

    rest = []
    for label, modules, _ in builds:
        top = modules[args.top]
        macro_cells = sum(count for count, _ in top["macros"].values())
        macro_area = sum(area for _, area in top["macros"].values())
        rest.append((label, top["cells"] - macro_cells, top["flops"], top["area"] - macro_area))
    line(f"rest of {args.top}", rest)
    line("whole design", [(label, modules[HIERARCHY]["cells"], modules[HIERARCHY]["flops"],
                           modules[HIERARCHY]["area"]) for label, modules, _ in builds])
    print(f"{name}: PASS ({len(builds)} reports, the modules add up to each whole design)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
