#!/usr/bin/env python3
"""Layout report check."""
import argparse
import os
import re
import sys

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

SIGNOFF_LINES = {
    "worst": re.compile(r"^worst (\w+) (\w+) (-?\d+\.\d+) (\S+) (\S+)$"),
    "failing": re.compile(r"^failing (\w+) (\w+) (\d+)$"),
    "no_paths": re.compile(r"^no_paths (\w+) (\w+)$"),
    "unrouted_net": re.compile(r"^unrouted_net (\S+)$"),
    "nets": re.compile(r"^nets (\d+) unrouted (\d+)$"),
    "instances": re.compile(r"^instances (\d+) macros (\d+)$"),
}

ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
ROUTE_DONE = re.compile(r"\[INFO DRT-0198\] Complete detail routing\.")
ANTENNA_NETS = re.compile(r"\[INFO ANT-0002\] Found (\d+) net violations\.")
DESIGN_AREA = re.compile(r"^Design area (\d+) um\^2 (\d+)% utilization\.$")
DIE_BOX = re.compile(r"\[INFO IFP-0100\] Die BBox:\s+\(\s*([\d.]+)\s+([\d.]+)\s*\)\s+\(\s*([\d.]+)\s+([\d.]+)\s*\)")
ERROR = re.compile(r"^\[ERROR |^ERROR:|^Error:")


class Judge:
    def __init__(self):
        self.faults = []

    def fail(self, message):
        self.faults.append(message)
        print(f"pnr-check: FAIL {message}")

    def note(self, message):
        print(f"pnr-check: {message}")


def read_lines(judge, path):
    if not os.path.isfile(path):
        judge.fail(f"missing {path}")
        return []
    with open(path, errors="replace") as handle:
        return handle.read().splitlines()


# Read the sign-off figures that the final report hook writes
def check_signoff(judge, path):
    worst = {}
    failing = {}
    nets = None
    instances = None
    for number, line in enumerate(read_lines(judge, path), 1):
        kind = line.split(" ", 1)[0]
        pattern = SIGNOFF_LINES.get(kind)
        match = pattern.match(line) if pattern else None
        if not match:
            judge.fail(f"unparsed line {number} of {path}: {line!r}")
            continue
        if kind == "worst":
            corner, check, slack, start, end = match.groups()
            worst[(corner, check)] = (float(slack), start, end)
        elif kind == "failing":
            corner, check, count = match.groups()
            failing[(corner, check)] = int(count)
        elif kind == "no_paths":
            judge.fail(f"no timed path for {match.group(2)} at the {match.group(1)} corner")
        elif kind == "unrouted_net":
            judge.note(f"unrouted net {match.group(1)}")
        elif kind == "nets":
            nets = (int(match.group(1)), int(match.group(2)))
        elif kind == "instances":
            instances = (int(match.group(1)), int(match.group(2)))

    for corner in CORNERS:
        for check in CHECKS:
            key = (corner, check)
            if key not in worst or key not in failing:
                judge.fail(f"no {check} figure for the {corner} corner")
                continue
            slack, start, end = worst[key]
            judge.note(f"{corner} {check}: worst slack {slack:.3f} ns from {start} to {end}, "
                       f"{failing[key]} failing endpoints")
            if slack < 0 or failing[key] > 0:
                judge.fail(f"{check} slack is negative at the {corner} corner")

    if nets is None:
        judge.fail("no routed net count")
    else:
        judge.note(f"{nets[0]} signal nets, {nets[1]} unrouted")
        if nets[1] > 0:
            judge.fail(f"{nets[1]} nets are not routed")
    if instances is None:
        judge.fail("no cell count")
    else:
        judge.note(f"{instances[0]} cells without fillers and taps, {instances[1]} macro")


# Take the router's last violation count and its closing message
def check_route(judge, log_path, drc_path):
    lines = read_lines(judge, log_path)
    counts = [int(match.group(1)) for line in lines for match in [ROUTE_VIOLATIONS.search(line)] if match]
    if not any(ROUTE_DONE.search(line) for line in lines):
        judge.fail(f"the router did not complete in {log_path}")
    if not counts:
        judge.fail(f"no violation count in {log_path}")
    else:
        judge.note(f"router: {counts[-1]} DRC violations after {len(counts)} counts")
        if counts[-1] > 0:
            judge.fail(f"the router left {counts[-1]} DRC violations")
    antenna = [int(match.group(1)) for line in lines for match in [ANTENNA_NETS.search(line)] if match]
    if not antenna:
        judge.fail(f"no antenna count in {log_path}")
    elif antenna[-1] > 0:
        judge.fail(f"{antenna[-1]} nets break the antenna rules")
    else:
        judge.note("antenna check: 0 nets")

    drc_lines = [line for line in read_lines(judge, drc_path) if line.strip()]
    if os.path.isfile(drc_path) and drc_lines:
        markers = sum(1 for line in drc_lines if line.startswith("violation type"))
        judge.fail(f"{drc_path} lists {markers} violations")


# Fail on any error message of any step
def check_errors(judge, log_dir):
    if not os.path.isdir(log_dir):
        judge.fail(f"missing {log_dir}")
        return
    for name in sorted(os.listdir(log_dir)):
        if not name.endswith(".log"):
            continue
        for line in read_lines(judge, os.path.join(log_dir, name)):
            if ERROR.search(line):
                judge.fail(f"{name}: {line.strip()}")


def report_area(judge, log_dir):
    for line in read_lines(judge, os.path.join(log_dir, "6_report.log")):
        match = DESIGN_AREA.match(line.strip())
        if match:
            judge.note(f"cell area {int(match.group(1)):,} um2, {match.group(2)}% of the core")
            break
    else:
        judge.fail("no design area in 6_report.log")
    for line in read_lines(judge, os.path.join(log_dir, "2_1_floorplan.log")):
        match = DIE_BOX.search(line)
        if match:
            width = float(match.group(3)) - float(match.group(1))
            height = float(match.group(4)) - float(match.group(2))
            judge.note(f"die {width:.1f} um x {height:.1f} um")
            break
    else:
        judge.fail("no die size in 2_1_floorplan.log")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    judge = Judge()
    check_signoff(judge, os.path.join(args.reports, "6_signoff.rpt"))
    check_route(judge, os.path.join(args.logs, "5_2_route.log"),
                os.path.join(args.reports, "5_route_drc.rpt"))
    check_errors(judge, args.logs)
    report_area(judge, args.logs)
    for result in ("6_final.v", "6_final.gds"):
        if not os.path.isfile(os.path.join(args.results, result)):
            judge.fail(f"missing result {result}")

    if judge.faults:
        print(f"pnr-check: FAIL ({len(judge.faults)} faults)")
        return 1
    print("pnr-check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
