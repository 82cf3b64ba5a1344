#!/usr/bin/env python3
"""Count the flop bits that toggle in the idle window."""
import argparse
import collections
import json
import os
import re
import subprocess
import sys

TOGGLE_PAGE = "v_toggle/"
EDGES = ("POS", "NEG", "BOTH")
INDEX = re.compile(r"\[[^\]]*\]")


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("coverage", help="coverage file written at the end of the window")
    parser.add_argument("--flist", required=True, help="flattened file list of the run")
    parser.add_argument("--top", required=True, help="testbench top module")
    parser.add_argument("--workdir", required=True, help="folder for the design tree")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--scope", required=True, help="hierarchy of the design under test")
    parser.add_argument("--clock", required=True, help="hierarchical name of the window clock")
    parser.add_argument("--cycles", type=int, required=True, help="window length in cycles")
    parser.add_argument("--probe", required=True,
                        help="wide testbench signal whose bit 0 alone toggles every cycle")
    parser.add_argument("--limit", type=float, default=0.05, help="fraction that fails")
    parser.add_argument("--exclude-module", action="append", default=[],
                        help="module whose state is not flops (RAM models)")
    parser.add_argument("--require-unit", action="append", default=[],
                        help="instance under the design whose flops the window must count")
    parser.add_argument("--show", type=int, default=12, help="toggling signals to list")
    return parser.parse_args()


def write_tree(args):
    """Run Verilator on the file list and return the parsed design tree."""
    os.makedirs(args.workdir, exist_ok=True)
    output = os.path.join(args.workdir, "design.tree.json")
    command = [args.verilator, "--json-only", "--timing", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-f", args.flist, "--top-module", args.top,
               "-Mdir", args.workdir, "--json-only-output", output,
               "--json-only-meta-output", os.path.join(args.workdir, "design.meta.json")]
    if os.path.exists(output):
        os.remove(output)
    print("Reading the design tree:", " ".join(command))
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(output):
        print(result.stdout[-3000:])
        print(result.stderr[-3000:])
        fail("Verilator could not write the design tree")
    with open(output) as handle:
        return json.load(handle)


def children(node):
    for value in node.values():
        if isinstance(value, list):
            for item in value:
                if isinstance(item, dict):
                    yield item


def is_clocked(always):
    if always.get("keyword") == "always_ff":
        return True
    stack = list(always.get("sentreep", []))
    while stack:
        node = stack.pop()
        if node.get("type") == "SENITEM" and node.get("edgeType") in EDGES:
            return True
        stack.extend(children(node))
    return False


def written_vars(node, found):
    """Collect the variables a left-hand side writes, not those that index it."""
    if node.get("type") == "VARREF" and node.get("access") in ("WR", "RW"):
        found.add(node["varp"])
    for child in children(node):
        written_vars(child, found)


# A flop is a variable written by a non-blocking assignment in an edge-triggered
# always block, read from the design tree that Verilator writes for the same file
# list. House style names every register with an _r suffix, but the outputs of the
# igp_flop wrappers carry that suffix too and would count twice, so the rule is
# only reported on. This leaves out latches (the clock-gate cells), the rows of
# the work RAM model (a macro in silicon, excluded by module), registers written
# with a blocking assignment and names that begin with an underscore (the state
# Verilator adds for $past, which toggle coverage skips too).
def module_flops(module):
    """Return the flop names of one module, prefixed by their generate blocks."""
    names = {}
    targets = set()

    def walk(node, scope, clocked):
        kind = node.get("type")
        if kind == "VAR":
            names[node["addr"]] = ".".join(scope + [node["name"]])
        if kind == "GENBLOCK" and node.get("name"):
            scope = scope + [node["name"]]
        if kind == "ALWAYS":
            clocked = is_clocked(node)
        if kind == "ASSIGNDLY" and clocked:
            for side in node.get("lhsp", []):
                written_vars(side, targets)
        for child in children(node):
            walk(child, scope, clocked)

    walk(module, [], False)
    return {names[addr] for addr in targets
            if addr in names and not names[addr].split(".")[-1].startswith("_")}


def read_flops(tree):
    flops = {}
    for module in tree.get("modulesp", []):
        if module.get("type") == "MODULE":
            flops[module["name"]] = module_flops(module)
    return flops


def read_points(path):
    """Return (instance, module, bit name, direction, count) for every toggle point."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
            page = fields.get("page", "")
            if fields.get("t") != "toggle" or not page.startswith(TOGGLE_PAGE):
                continue
            name, _, direction = fields["o"].rpartition(":")
            points.append((fields["h"], page[len(TOGGLE_PAGE):], name, direction, int(count)))
    return points


def flop_of(name, flops):
    """Return the flop a toggle point belongs to, or None."""
    for cut in range(len(name), 0, -1):
        if (cut == len(name) or name[cut] in ".[") and name[:cut] in flops:
            return name[:cut]
    return None


def main():
    args = parse_args()

    # Read the toggle points of the window
    if not os.path.exists(args.coverage):
        fail(f"{args.coverage} is missing, so the window was never closed")
    points = read_points(args.coverage)
    print(f"Read {len(points)} toggle points from {args.coverage}")
    if not points:
        fail("no toggle points, so the run was built without toggle coverage")

    # Check the window length on the clock, as the counters were cleared at its start
    clock_scope, _, clock_name = args.clock.rpartition(".")
    rises = [count for (inst, _, name, direction, count) in points
             if inst == clock_scope and name == clock_name and direction == "0->1"]
    if len(rises) != 1:
        fail(f"no toggle point for the clock {args.clock}")
    print(f"Clock {args.clock} rose {rises[0]} times in the window")
    if rises[0] != args.cycles:
        fail(f"the window holds {rises[0]} cycles, expected {args.cycles}")

    # Check the counts of a wide signal on the probe
    probe_scope, _, probe_name = args.probe.rpartition(".")
    probe = collections.defaultdict(int)
    for inst, _, name, _, count in points:
        if inst == probe_scope and name.startswith(probe_name + "["):
            probe[int(name[len(probe_name) + 1:-1])] += count
    others = sum(count for bit, count in probe.items() if bit != 0)
    print(f"Probe {args.probe}: {len(probe)} bits, bit 0 toggled {probe.get(0, 0)} times, "
          f"the others {others} times")
    if len(probe) <= 64 or probe.get(0) != args.cycles or others != 0:
        fail("the toggle counts of the wide probe are wrong")

    # Find the flops of every module
    flops = read_flops(write_tree(args))
    print(f"Found {sum(len(names) for names in flops.values())} flop variables "
          f"in {len(flops)} modules")

    # Group the points under the design by flop bit
    inside = [point for point in points
              if point[0] == args.scope or point[0].startswith(args.scope + ".")]
    if not inside:
        fail(f"no toggle points under {args.scope}")
    instances = {}
    bits = collections.defaultdict(int)
    seen = collections.defaultdict(set)
    not_flops = set()
    for inst, module, name, direction, count in inside:
        instances[inst] = module
        if module in args.exclude_module:
            continue
        flop = flop_of(name, flops.get(module, set()))
        if flop is None:
            if INDEX.sub("", name).split(".")[-1].endswith("_r"):
                not_flops.add(f"{inst}.{INDEX.sub('', name)}")
            continue
        seen[inst].add(flop)
        bits[(inst, flop, name)] += count

    # Every module must be in the tree, and every flop of every instance must have
    # toggle points
    unknown = sorted({module for module in instances.values()
                      if module not in flops and module not in args.exclude_module})
    if unknown:
        fail(f"modules missing from the design tree: {', '.join(unknown)}")
    missing = []
    for inst, module in sorted(instances.items()):
        if module in args.exclude_module:
            continue
        for flop in sorted(flops.get(module, set()) - seen[inst]):
            missing.append(f"{inst}.{flop}")
    if missing:
        for name in missing[:20]:
            print(f"  no toggle points: {name}")
        fail(f"{len(missing)} flops have no toggle points (raise --coverage-max-width?)")

    # Report flops outside the naming rule
    unnamed = sorted({module + "." + flop for module, names in flops.items()
                      if module in instances.values() and module not in args.exclude_module
                      for flop in names if not flop.endswith("_r")})
    print(f"Flops without the _r suffix: {len(unnamed)}")
    for name in unnamed[:args.show]:
        print(f"  {name}")
    print(f"Signals named _r that are not flops (not counted): {len(not_flops)}")
    for name in sorted(not_flops)[:args.show]:
        print(f"  {name}")

    # Count the bits that toggled, in either direction
    total = len(bits)
    if total == 0:
        fail("no flop bits under the design")
    per_signal = collections.defaultdict(lambda: [0, 0, 0])
    per_unit = collections.defaultdict(lambda: [0, 0])
    toggled = 0
    for (inst, flop, _), count in bits.items():
        signal = per_signal[f"{inst}.{flop}"]
        signal[1] += 1
        unit = inst[len(args.scope):].lstrip(".").split(".")[0] or "(top)"
        per_unit[unit][1] += 1
        if count:
            toggled += 1
            signal[0] += 1
            signal[2] = max(signal[2], count)
            per_unit[unit][0] += 1

    # Show where the toggles are
    print("Flop bits per unit (toggled / total):")
    for unit, (hit, size) in sorted(per_unit.items()):
        print(f"  {unit:28s} {hit:7d} / {size:7d}")
    busy = sorted(((hit, most, name, size) for name, (hit, size, most) in per_signal.items()
                   if hit), reverse=True)
    print(f"Toggling signals: {len(busy)}")
    for hit, most, name, size in busy[:args.show]:
        print(f"  {name}: {hit} of {size} bits, up to {most} toggles a bit")

    # A unit that lost its flops from the list would go unnoticed in the fraction
    for unit in args.require_unit:
        if per_unit.get(unit, [0, 0])[1] == 0:
            fail(f"no flop bits counted under {unit}")

    fraction = toggled / total
    print(f"Idle window of {args.cycles} cycles: {toggled} of {total} flop bits toggled "
          f"({100.0 * fraction:.3f}%), limit {100.0 * args.limit:.1f}%")
    if fraction >= args.limit:
        fail("too many flops toggle in idle")
    print("PASS: idle toggle fraction under the limit")


if __name__ == "__main__":
    main()
