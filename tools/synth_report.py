#!/usr/bin/env python3
"""Synthesis and corner timing summary."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
BIT = re.compile(r"\[\d+\]$")
HOLD_KEYS = (
    "hold_wns",
    "hold_tns",
    "hold_failing_endpoints",
    "endpoints",
    "hold_wns_no_uncertainty",
    "hold_failing_endpoints_no_uncertainty",
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def find(pattern, text, what, flags=0):
    match = re.search(pattern, text, re.MULTILINE | flags)
    if not match:
        raise ReportError(f"cannot parse {what}")
    return match


def parse_estimate(log):
    """Cells, registers, area and slack of the synthesis estimate (FLOW-040)."""
    match = find(
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
        r"the clock of ([\d.]+) ns is (met with|missed by) ([\d.]+) ns",
        log,
        "the FLOW-040 result line",
    )
    slack = float(match.group(6))
    if match.group(5) == "missed by":
        slack = -slack
    result = {
        "cells": int(match.group(1)),
        "registers": int(match.group(2)),
        "area": float(match.group(3)),
        "period": float(match.group(4)),
        "slack": slack,
        "loose": None,
        "out_of_reach": "[FLOW-042]" in log,
        "latest": None,
    }
    loose = re.search(r"\[FLOW-041\].*would have some ([\d.]+) ns to spare", log)
    if loose:
        result["loose"] = float(loose.group(1))
    latest = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);", log)
    if latest:
        result["latest"] = (latest.group(1), latest.group(2))
    return result


def parse_results(text):
    """Figures of the ideal-clock timing in the synthesis tool."""
    values = {}
    for key, pattern in (
        ("cells", r"^cells (\d+)$"),
        ("registers", r"^registers (\d+)$"),
        ("area", r"^area ([\d.]+)$"),
        ("wns", r"^worst slack (-?[\d.]+)$"),
        ("tns", r"^total negative slack (-?[\d.]+)$"),
    ):
        values[key] = float(find(pattern, text, f"'{key}' in results.txt").group(1))
    return values


def parse_cells(text):
    """Count flip-flops, latches, clock gates and macros in the flat cell list."""
    counts = {"flops": 0, "latches": 0, "clock_gates": 0, "macros": 0}
    total = find(r"^\s+(\d+)\s+[\d.]+ cells$", text, "the cell total in cells.txt")
    seen = 0
    for count, name in re.findall(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", text, re.MULTILINE):
        if name == "cells":
            continue
        count = int(count)
        seen += count
        if re.match(r"sg13g2_s?df", name):
            counts["flops"] += count
        elif re.match(r"sg13g2_dl[hl]", name):
            counts["latches"] += count
        elif re.match(r"sg13g2_lgcp", name):
            counts["clock_gates"] += count
        elif not name.startswith("sg13g2_"):
            counts["macros"] += count
    if seen != int(total.group(1)):
        raise ReportError(f"cells.txt rows add up to {seen}, not {total.group(1)}")
    return counts


def parse_hold(text):
    values = {}
    for key in HOLD_KEYS:
        match = find(rf"^{key} (\S+)$", text, f"'{key}' in the hold figures")
        try:
            values[key] = float(match.group(1))
        except ValueError as error:
            raise ReportError(f"'{key}' in the hold figures is not a number") from error
    return values


def group_hold_endpoints(text):
    """Endpoints that fail hold without the uncertainty, by pin group: a bus of a macro
    pin, or the data pins of flip-flops."""
    groups = {}
    for line in text.splitlines():
        endpoint = line.strip()
        if not endpoint:
            continue
        if "/" not in endpoint:
            group = f"port {BIT.sub('', endpoint)}"
        else:
            instance, pin = endpoint.rsplit("/", 1)
            if re.fullmatch(r"D|GATE", pin) or "$" in instance:
                group = f"flip-flop or gate pin {pin}"
            else:
                group = f"{instance}/{BIT.sub('', pin)}"
        groups[group] = groups.get(group, 0) + 1
    return groups


def parse_gate_figures(text):
    """Pin count and gating slacks of the integrated clock gates, if there are any."""
    pins = int(find(r"^clock_gate_pins (\d+)$", text, "'clock_gate_pins' in the hold figures").group(1))
    values = {"pins": pins}
    if pins:
        for key in ("clock_gate_setup", "clock_gate_hold", "clock_gate_hold_no_uncertainty"):
            match = find(rf"^{key} (-?[\d.]+)$", text, f"'{key}' in the hold figures")
            values[key] = float(match.group(1))
    return values


def parse_port_paths(text):
    """Input and output port pairs joined through logic alone, bus bits merged."""
    pairs = set()
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        match = re.match(r"^(\S+) (\S+)$", line)
        if not match:
            raise ReportError(f"cannot parse line {number} of port_paths.txt")
        pairs.add(tuple(re.sub(r"\[\d+\]$", "", name) for name in match.groups()))
    return sorted(pairs)


def parse_paths(text, corner):
    """Endpoints of the worst paths, with start and slack."""
    paths = re.findall(r"^Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+?),? ", text, re.MULTILINE)
    if not paths:
        raise ReportError(f"no paths in paths.txt at the {corner} corner")
    return [(start, end, float(slack)) for end, slack, start in paths]


def section_path(text, heading, what):
    """Worst path of one report section, or the reason it has no figure. A section that
    is missing, says no path was found or cannot be parsed fails that figure alone."""
    match = re.search(rf"^=== {re.escape(heading)}\n(.*?)(?=^=== |\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        return {"missing": f"no section for {what}"}
    section = match.group(1)
    end = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", section, re.MULTILINE)
    start = re.search(r"^Startpoint (\S+?),? ", section, re.MULTILINE)
    arrival = re.search(r"^\s+([\d.]+)\s+arrival at", section, re.MULTILINE)
    if not (end and start and arrival):
        first = next((line.strip() for line in section.splitlines() if line.strip()), "an empty section")
        return {"missing": f"no path parsed for {what}: {first}"}
    return {"start": start.group(1), "end": end.group(1), "slack": float(end.group(2)),
            "arrival": float(arrival.group(1))}


def parse_instance(text, instance):
    """Worst paths that end in and start from one instance."""
    return {direction: section_path(text, f"{direction} {instance}", f"the paths {direction} {instance}")
            for direction in ("to", "from")}


def parse_path(text, path):
    """Worst path of one register path section."""
    return section_path(text, f"path {path}", f"the path {path}")


def parse_module_estimate(text, module):
    """Worst register-to-register path inside one kept module by the layout estimate. The
    estimate lists the latest paths of each kind, so one between two registers of the
    module is among them unless the module has none."""
    match = re.search(rf"^Module {re.escape(module)}: .*?(?=^Module |\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        return {"missing": f"no section for {module} in estimate.txt"}
    paths = re.findall(r"^Path from (\S+/\S+) to (\S+/\S+): .*, slack (-?[\d.]+)$", match.group(0), re.MULTILINE)
    if not paths:
        return {"missing": f"no register-to-register path of {module} in estimate.txt"}
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    return {"start": start, "end": end, "slack": float(slack)}


def in_instance(name, instance):
    """Whether a dotted name lies in an instance, or is the instance itself."""
    return name == instance or name.startswith(instance + ".") or name.startswith(instance + "/")


def name_targets(targets):
    """Targets of a path for a report line, the pins of one instance named together."""
    names = []
    pins = {}
    for target in targets.split(","):
        if "/" in target:
            instance, pin = target.split("/", 1)
            if instance not in pins:
                pins[instance] = []
                names.append(instance)
            pins[instance].append(pin)
        else:
            names.append(target)
    return " and ".join(f"the pins {' '.join(pins[name])} of {name}" if name in pins else name for name in names)


def describe(path):
    if "missing" in path:
        return f"no figure ({path['missing']})"
    text = f"{path['start']} -> {path['end']}"
    if "arrival" in path:
        text += f", arrives {path['arrival']:.2f} ns"
    return text + f", slack {path['slack']:.3f} ns"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--instance", action="append", default=[])
    parser.add_argument("--path", action="append", default=[], help="FROM:TO,TO.. as given to the script")
    parser.add_argument("--clock-gates", type=int, required=True, help="integrated clock gates expected")
    parser.add_argument(
        "--port-path", action="append", default=[], help="allowed input:output pair with no register between"
    )
    parser.add_argument(
        "--estimate-module", action="append", default=[],
        help="INSTANCE=MODULE of a kept module whose inner path by the layout estimate is reported"
    )
    parser.add_argument(
        "--margin", action="append", default=[],
        help="INSTANCE=NS: compare every reported path that starts or ends in INSTANCE with this margin",
    )
    args = parser.parse_args()
    name = args.name

    try:
        estimate = parse_estimate(read(args.dir / "synth.log"))
        estimate_text = read(args.dir / "slow" / "estimate.txt") if args.estimate_module else ""
        module_estimates = {}
        for pair in args.estimate_module:
            if pair.count("=") != 1:
                raise ReportError(f"--estimate-module {pair} is not INSTANCE=MODULE")
            instance, module = pair.split("=")
            module_estimates[(instance, module)] = parse_module_estimate(estimate_text, module)
        margins = {}
        for margin in args.margin:
            if not re.fullmatch(r"[\w.]+=[\d.]+", margin):
                raise ReportError(f"--margin {margin} is not INSTANCE=NS")
            instance, value = margin.split("=")
            margins[instance] = float(value)
        cells = parse_cells(read(args.dir / "slow" / "cells.txt"))
        results = {}
        instances = {}
        register_paths = {}
        for corner in CORNERS:
            results[corner] = parse_results(read(args.dir / corner / "results.txt"))
            results[corner]["paths"] = parse_paths(read(args.dir / corner / "paths.txt"), corner)
            text = read(args.dir / corner / "instances.txt")
            instances[corner] = {instance: parse_instance(text, instance) for instance in args.instance}
            register_paths[corner] = {path: parse_path(text, path) for path in args.path}
        hold_text = read(args.dir / "hold" / "figures.txt")
        hold = parse_hold(hold_text)
        hold_groups = group_hold_endpoints(read(args.dir / "hold" / "hold_endpoints_no_uncertainty.txt"))
        if sum(hold_groups.values()) != int(hold["hold_failing_endpoints_no_uncertainty"]):
            raise ReportError("the list of endpoints that fail hold without the uncertainty does not match its count")
        gates = parse_gate_figures(hold_text)
        unchecked = read(args.dir / "hold" / "check_setup.txt").strip()
        port_paths = parse_port_paths(read(args.dir / "hold" / "port_paths.txt"))
        allowed = set()
        for pair in args.port_path:
            if pair.count(":") != 1:
                raise ReportError(f"--port-path {pair} is not input:output")
            allowed.add(tuple(pair.split(":")))
    except ReportError as error:
        print(f"{name}: FAIL ({error})")
        return 1

    # Check the reports agree with each other
    problems = []
    for corner in CORNERS:
        if int(results[corner]["cells"]) != estimate["cells"]:
            problems.append(f"the {corner} corner times {int(results[corner]['cells'])} cells, not {estimate['cells']}")
    # The synthesis tool counts latches as registers, but not integrated clock gates
    if cells["flops"] + cells["latches"] != estimate["registers"]:
        problems.append("flip-flops and latches do not add up to the register count")

    print(f"{name}: clock {estimate['period']:.2f} ns")
    print(f"{name}: cells {estimate['cells']}, area {estimate['area']:.0f} um2")
    print(f"{name}: flip-flops {cells['flops']}, macros {cells['macros']}")
    print(f"{name}: integrated clock gates {cells['clock_gates']} (expected {args.clock_gates}), latches {cells['latches']}")
    if port_paths:
        for start, end in port_paths:
            print(f"{name}: port to port through logic: {start} -> {end}")
    else:
        print(f"{name}: port to port through logic: none")
    print(f"{name}: slow corner setup slack, layout estimate: {estimate['slack']:.2f} ns")
    if estimate["latest"]:
        print(f"{name}:   latest path {estimate['latest'][0]} -> {estimate['latest'][1]}")
    if estimate["loose"] is not None:
        print(f"{name}:   a build for speed would have about {estimate['loose']:.2f} ns to spare")
    for corner in CORNERS:
        print(
            f"{name}: {corner} corner setup slack, ideal clock: worst {results[corner]['wns']:.3f} ns, "
            f"total {results[corner]['tns']:.3f} ns"
        )
        for start, end, slack in results[corner]["paths"]:
            if slack < 0:
                print(f"{name}:   failing path {start} -> {end}, slack {slack:.3f} ns")
        for instance, paths in instances[corner].items():
            for direction in ("to", "from"):
                print(f"{name}:   worst path {direction} {instance}: {describe(paths[direction])}")
        for label, path in register_paths[corner].items():
            source, targets = label.split(":")
            print(f"{name}:   worst path from {source} into {name_targets(targets)}: {describe(path)}")
    for (_, module), path in module_estimates.items():
        print(f"{name}: slow corner setup slack, layout estimate, inside {module}: {describe(path)}")
    print(
        f"{name}: fast corner hold slack, ideal clock: worst {hold['hold_wns']:.3f} ns, "
        f"total {hold['hold_tns']:.1f} ns, {int(hold['hold_failing_endpoints'])} of "
        f"{int(hold['endpoints'])} endpoints fail"
    )
    print(
        f"{name}:   without the hold uncertainty: worst {hold['hold_wns_no_uncertainty']:.3f} ns, "
        f"{int(hold['hold_failing_endpoints_no_uncertainty'])} endpoints fail"
    )
    for group, count in sorted(hold_groups.items()):
        print(f"{name}:     {count} at {group}")
    if gates["pins"]:
        print(
            f"{name}: fast corner clock-gate enables, ideal clock: setup {gates['clock_gate_setup']:.3f} ns, "
            f"hold {gates['clock_gate_hold']:.3f} ns, "
            f"hold without the uncertainty {gates['clock_gate_hold_no_uncertainty']:.3f} ns"
        )
    for line in unchecked.splitlines():
        print(f"{name}: constraint check: {line.strip()}")

    # Compare the paths of an instance with its margin. A figure under the margin is
    # reported, and only a negative one fails.
    for instance, margin in margins.items():
        figures = []
        for corner in CORNERS:
            for other, paths in instances[corner].items():
                if in_instance(other, instance):
                    figures += [(corner, f"{direction} {other}", paths[direction]) for direction in ("to", "from")]
            for label, path in register_paths[corner].items():
                source, targets = label.split(":")
                if in_instance(source, instance) or any(in_instance(target, instance) for target in targets.split(",")):
                    figures.append((corner, f"from {source} into {targets}", path))
        for (other, module), path in module_estimates.items():
            if in_instance(other, instance):
                figures.append(("slow", f"inside {module} by the layout estimate", path))
        timed = [figure for figure in figures if "missing" not in figure[2]]
        if not timed:
            problems.append(f"no path of {instance} is timed")
            continue
        corner, what, worst = min(timed, key=lambda figure: figure[2]["slack"])
        under = [figure for figure in timed if figure[2]["slack"] < margin]
        verdict = "met" if not under else f"missed by {len(under)} of {len(timed)}"
        print(f"{name}: paths of {instance} against the {margin:.2f} ns margin: {verdict}, worst {worst['slack']:.3f} ns "
              f"at the {corner} corner, {what}")
        for corner, what, path in under:
            print(f"{name}:   under the margin at the {corner} corner: {what}, {path['slack']:.3f} ns")

    # Judge the clock gates, latches and port-to-port paths
    if cells["clock_gates"] != args.clock_gates:
        problems.append(f"{cells['clock_gates']} integrated clock gates, expected {args.clock_gates}")
    if gates["pins"] != cells["clock_gates"]:
        problems.append(f"{gates['pins']} clock-gate enables timed, for {cells['clock_gates']} clock gates")
    if cells["latches"] != 0:
        problems.append(f"{cells['latches']} latches, expected none")
    for start, end in port_paths:
        if (start, end) not in allowed:
            problems.append(f"{start} reaches {end} through logic alone")

    # Judge setup at both corners; hold waits for the clock tree and its repair
    if estimate["out_of_reach"]:
        problems.append("the clock is out of reach (FLOW-042)")
    if estimate["slack"] < 0:
        problems.append(f"setup missed by {-estimate['slack']:.2f} ns by the layout estimate")
    for corner in CORNERS:
        if results[corner]["wns"] < 0:
            problems.append(f"setup missed by {-results[corner]['wns']:.3f} ns at the {corner} corner")
        for instance, paths in instances[corner].items():
            for direction in ("to", "from"):
                if "missing" in paths[direction]:
                    problems.append(f"the worst path {direction} {instance} has no figure at the {corner} corner")
                elif paths[direction]["slack"] < 0:
                    problems.append(f"the worst path {direction} {instance} fails at the {corner} corner")
        for label, path in register_paths[corner].items():
            if "missing" in path:
                problems.append(f"the path {label} has no figure at the {corner} corner")
            elif path["slack"] < 0:
                problems.append(f"the path {label} fails at the {corner} corner")
    for (_, module), path in module_estimates.items():
        if "missing" in path:
            problems.append(f"the layout estimate inside {module} has no figure")
        elif path["slack"] < 0:
            problems.append(f"the layout estimate inside {module} misses setup")

    if problems:
        for problem in problems:
            print(f"{name}: {problem}")
        print(f"{name}: FAIL")
        return 1
    print(
        f"{name}: PASS (setup met at both corners, clock gates and port paths as expected; "
        "hold is judged after the clock tree)"
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
