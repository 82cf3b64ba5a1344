#!/usr/bin/env python3
"""Cells and flip-flops of duplicated instances, and of single kept units, in a flat netlist."""

import argparse
import re
import sys
from pathlib import Path

FLOP = re.compile(r"sg13g2_s?df")
INSTANCE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$.\[\]]*)\s*\($")
ESTIMATE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_netlist(text):
    """Cell type by instance name, for a netlist of one module."""
    if len(re.findall(r"^module ", text, re.MULTILINE)) != 1:
        raise ReportError("the netlist is not flat")
    cells = {}
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if match:
            cells[match.group(2).lstrip("\\")] = match.group(1)
    return cells


def parse_record(text):
    """Fate and twin of each register bit, levels joined by dots."""
    bits = {}
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            raise ReportError(f"cannot parse line {number} of the register record")
        source, fate, _, _, _, detail = fields
        twin = detail.replace("/", ".") if fate == "merged" else None
        bits[source.replace("/", ".")] = (fate, twin)
    if not bits:
        raise ReportError("the register record is empty")
    return bits


def parse_modules(text):
    """Cells and area of each module of the report by module."""
    modules = {}
    for name, body in re.findall(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text, re.MULTILINE | re.DOTALL):
        cells = re.search(r"^\s+(\d+)\s+[\d.]+ cells$", body, re.MULTILINE)
        area = re.search(r"Chip area for module '\\?(\S+?)': ([\d.]+)$", body, re.MULTILINE)
        if cells and area and area.group(1) == name:
            modules[name] = (int(cells.group(1)), float(area.group(2)))
    return modules


def parse_copy(text):
    if text.count("=") != 1:
        raise ReportError(f"--copy {text} is not NAME=INSTANCE,INSTANCE")
    name, instances = text.split("=")
    return name, instances.split(",")


def parse_unit(text):
    if text.count("=") != 1:
        raise ReportError(f"--unit {text} is not INSTANCE=MODULE")
    return tuple(text.split("="))


def under(name, instance):
    return name.startswith(instance + ".")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--record", required=True, type=Path)
    parser.add_argument("--log", required=True, type=Path, help="synthesis log with the cell count")
    parser.add_argument("--copy", action="append", required=True, help="NAME=INSTANCE,INSTANCE")
    parser.add_argument("--own", help="instance that holds the copies, for its own registers")
    parser.add_argument("--modules", type=Path, help="report by module, where the copies' modules are kept")
    parser.add_argument("--copy-modules", help="the modules of one copy, MODULE,MODULE")
    parser.add_argument("--own-module", help="the module of the instance given to --own")
    parser.add_argument("--unit", action="append", default=[], help="INSTANCE=MODULE of a unit kept in place")
    args = parser.parse_args()
    name = args.name

    try:
        copies = [parse_copy(text) for text in args.copy]
        units = [parse_unit(text) for text in args.unit]
        cells = parse_netlist(read(args.netlist))
        bits = parse_record(read(args.record))
        estimate = ESTIMATE.search(read(args.log))
        if not estimate:
            raise ReportError("cannot parse the FLOW-040 result line")
        if len(copies) < 2 or len({len(instances) for _, instances in copies}) != 1:
            raise ReportError("give two or more copies with the same number of instances")
        modules = parse_modules(read(args.modules)) if args.modules else {}
        wanted = (args.copy_modules.split(",") if args.copy_modules else []) + [args.own_module or ""]
        wanted += [module for _, module in units]
        for module in filter(None, wanted):
            if module not in modules:
                raise ReportError(f"no cells or area of the module {module} in {args.modules}")
    except ReportError as error:
        print(f"{name}: FAIL ({error})")
        return 1

    problems = []
    if len(cells) != int(estimate.group(1)):
        problems.append(f"the netlist holds {len(cells)} cells, the synthesis log {estimate.group(1)}")

    # Count the cells and flip-flops under each copy
    counts = {}
    for copy, instances in copies:
        members = [cell for cell in cells if any(under(cell, instance) for instance in instances)]
        flops = sum(1 for cell in members if FLOP.match(cells[cell]))
        counts[copy] = (len(members), flops)
        print(f"{name}: copy {copy} ({' '.join(instances)}): {len(members):,} cells, {flops:,} flip-flops")
        if args.copy_modules:
            module_cells = sum(modules[module][0] for module in args.copy_modules.split(","))
            module_area = sum(modules[module][1] for module in args.copy_modules.split(","))
            print(f"{name}:   by module ({args.copy_modules}): {module_cells:,} cells, area {module_area:,.0f} um2")
            if module_cells != len(members):
                problems.append(f"copy {copy} has {len(members)} cells in the netlist, {module_cells} by module")
        for instance in instances:
            if not any(under(cell, instance) for cell in cells):
                problems.append(f"no cell of {instance} in the netlist")

    # Count what the holding instance adds outside the copies
    if args.own:
        inside = [instance for _, instances in copies for instance in instances]
        own = [cell for cell in cells if under(cell, args.own) and not any(under(cell, i) for i in inside)]
        flops = sum(1 for cell in own if FLOP.match(cells[cell]))
        print(f"{name}: {args.own} outside the copies: {len(own):,} cells, {flops:,} flip-flops")
        if args.own_module:
            module_cells, module_area = modules[args.own_module]
            print(f"{name}:   by module ({args.own_module}): {module_cells:,} cells, area {module_area:,.0f} um2")
            if module_cells != len(own):
                problems.append(f"{args.own} has {len(own)} cells of its own in the netlist, {module_cells} by module")

    # Count each single unit kept in place, from the netlist and by module
    for instance, module in units:
        members = [cell for cell in cells if under(cell, instance)]
        flops = sum(1 for cell in members if FLOP.match(cells[cell]))
        module_cells, module_area = modules[module]
        print(f"{name}: {instance} ({module}): {len(members):,} cells, {flops:,} flip-flops, "
              f"area {module_area:,.0f} um2")
        if not members:
            problems.append(f"no cell of {instance} in the netlist")
        elif module_cells != len(members):
            problems.append(f"{instance} has {len(members)} cells in the netlist, {module_cells} by module")

    first, first_instances = copies[0]
    for copy, _ in copies[1:]:
        if counts[copy][1] != counts[first][1]:
            problems.append(f"copy {copy} has {counts[copy][1]} flip-flops, copy {first} {counts[first][1]}")

    # Judge each register bit of a copy by its fate: a bit may be merged only within its
    # own instance, and must fare as the same bit of the first copy
    for copy, instances in copies:
        fates = {}
        for index, instance in enumerate(instances):
            for source, (fate, twin) in bits.items():
                if not under(source, instance):
                    continue
                fates[fate] = fates.get(fate, 0) + 1
                if twin is not None and not under(twin, instance):
                    problems.append(f"{source} of copy {copy} is merged into {twin}")
                if copy == first:
                    continue
                relative = source[len(instance):]
                reference = bits.get(first_instances[index] + relative)
                if reference is None:
                    problems.append(f"{source} of copy {copy} has no bit in copy {first}")
                elif reference[0] != fate:
                    problems.append(f"{source} is {fate} in copy {copy}, {reference[0]} in copy {first}")
        if not fates:
            problems.append(f"the register record has no bit of copy {copy}")
        summary = ", ".join(f"{count:,} {fate}" for fate, count in sorted(fates.items()))
        print(f"{name}: register bits of copy {copy}: {summary or 'none'}")

    if problems:
        for problem in problems[:20]:
            print(f"{name}: {problem}")
        if len(problems) > 20:
            print(f"{name}: and {len(problems) - 20} more")
        print(f"{name}: FAIL (copies)")
        return 1
    print(f"{name}: copies kept apart, with equal flip-flop counts and no bit merged across them")
    return 0


if __name__ == "__main__":
    sys.exit(main())
