#!/usr/bin/env python3
"""Runs log of a release: tool versions and the closing lines of each sign-off run."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

SYNTH_NOTES = re.compile(r"^Note: \[FLOW-04[0-6]\]")
LAYOUT_NOTES = re.compile(r"^Note: \[FLOW-0(4[0-6]|5[01])\]")
SYNTH_CLOSING = re.compile(r"^synth: (slow|fast) corner setup slack|^synth:   failing path|^synth: setup missed"
                           r"|^synth:   worst path .*\bu_pka\b|^synth: paths of .* margin|^synth:   under the margin"
                           r"|^synth: .* (has no figure|fails at)|^synth: (PASS|FAIL)")
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = \d+\.")
ROUTER_DONE = re.compile(r"\[INFO DRT-0198\] Complete detail routing\.")
ANTENNA = re.compile(r"\[INFO ANT-0002\] Found \d+ net violations\.")
STAMP = re.compile(r"^\[\d{4}-\d\d-\d\d [\d:.]+\] ")
STEP_NAMES = {"pnr": "make pnr (router and layout check)", "equiv": "make equiv"}


class LogError(Exception):
    pass


TESTBENCH = ["dv/top", "dv/gate", "dv/unit/wram"]


def last_commit(paths):
    return subprocess.run(["git", "log", "-1", "--format=%h", "--"] + paths, capture_output=True, text=True,
                          check=True).stdout.strip()


def rtl_state():
    """Revisions of the RTL and of the gate-level testbench files, and any uncommitted
    change under them."""
    revision = last_commit(["rtl"])
    testbench = last_commit(TESTBENCH)
    if not revision or not testbench:
        raise LogError("no commit touches rtl/ or the testbench folders")
    changed = subprocess.run(["git", "status", "--porcelain", "--", "rtl"] + TESTBENCH, capture_output=True,
                             text=True, check=True).stdout.split("\n")
    lines = [f"revision {revision}", f"testbench {testbench}"]
    lines += [f"changed {line[3:]}" for line in changed if line.strip()]
    return "\n".join(lines)


def read(path):
    if not path.is_file():
        raise LogError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


def pick(lines, pattern, what, missing, last=False):
    found = [STAMP.sub("", line.rstrip()) for line in lines if pattern.search(line)]
    if not found:
        missing.append(what)
        return [f"(no {what})"]
    return found[-1:] if last else found


def section(step, signoff):
    """Heading, output lines and exit code of one step."""
    rc_file = signoff / f"{step}.rc"
    if not rc_file.is_file():
        raise LogError(f"step {step} did not run")
    code, seconds = rc_file.read_text().split()
    minutes = int(seconds) / 60
    heading = f"## {STEP_NAMES.get(step, 'make ' + step)} (exit {code}, {minutes:.1f} minutes)"
    return heading, read(signoff / f"{step}.out"), int(code)


def write_log(args):
    signoff = Path(args.signoff)
    missing = []
    start = read(signoff / "rtl_start.txt")
    end = read(signoff / "rtl_end.txt")
    revision = start[0].split()[1]
    testbench = start[1].split()[1]
    text = [f"# {args.title}: tool versions and closing lines", ""]
    if start == end and len(start) == 2:
        text.append(f"RTL of revision {revision}, the last commit that touches rtl/, and gate-level testbench")
        text.append(f"files of revision {testbench}, with no uncommitted change under rtl/, {', '.join(TESTBENCH)}")
        text.append("before or after the runs.")
    else:
        text.append(f"RTL at the start: {', '.join(start)}; at the end: {', '.join(end)}. These runs do not count.")
        missing.append("one clean revision of the RTL and testbench over the runs")
    text += ["", "## Versions"] + read(signoff / "versions.txt")

    failed = []
    for step in args.steps.split():
        heading, out, code = section(step, signoff)
        if code != 0:
            failed.append(f"make {step} exit {code}")
        text += ["", heading]
        if step == "synth":
            text += pick(read(Path(args.synth_log)), SYNTH_NOTES, "FLOW-040 line of synthesis", missing)
            text += pick(out, SYNTH_CLOSING, "slack line of make synth", missing)
        elif step == "synth-units":
            text += pick(out, re.compile(r"^synth-units: "), "unit line", missing)
        elif step == "pnr":
            text += ["Synthesis for layout:"]
            text += pick(read(Path(args.pnr_synth_log)), LAYOUT_NOTES, "FLOW-040 line of synthesis for layout",
                         missing)
            text += pick(out, re.compile(r"^pnr-synth: (copy|register|copies)"), "copy line of pnr-synth",
                         missing)
            route = read(Path(args.route_logs) / "5_2_route.log")
            text += ["Router:"]
            text += pick(route, ROUTER_COUNT, "DRT-0199 line", missing, last=True)
            text += pick(route, ROUTER_DONE, "DRT-0198 line", missing, last=True)
            text += pick(route, ANTENNA, "ANT-0002 line", missing, last=True)
            text += ["Layout check:"]
            text += pick(out, re.compile(r"^pnr-check: "), "pnr-check line", missing)
        elif step == "equiv":
            # Give each verdict to the proof whose lines come before it
            proofs = {"equiv-synth": [], "equiv-routed": []}
            current = None
            for line in out:
                prefix = line.split(":", 1)[0]
                if prefix in proofs:
                    current = prefix
                if current:
                    proofs[current].append(line)
            for proof, lines in proofs.items():
                text += [f"{proof}:"]
                text += pick(lines, re.compile(rf"Verdict|^{proof}: (PASS|FAIL)"), f"verdict of {proof}", missing)
        elif step in ("gate", "gate-routed"):
            text += pick(out, re.compile(r"^gate-[a-z-]+: (PASS|FAIL)|TEST (PASSED|FAILED)|checks"),
                         f"result of make {step}", missing)
        elif step == "share-check":
            text += pick(out, re.compile(r": (PASS|FAIL)\b|^share-check: (PASS|FAIL)"),
                         "result of make share-check", missing)
        else:
            text += out[-3:]

    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(text) + "\n")
    print(f"signoff-log: wrote {args.out}")
    for what in missing:
        print(f"signoff-log: FAIL ({what})" if what.startswith("one ") else f"signoff-log: FAIL (no {what})")
    for what in failed:
        print(f"signoff: FAIL ({what})")
    if missing or failed:
        return 1
    print(f"signoff: PASS ({len(args.steps.split())} steps on RTL revision {revision})")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("rtl", help="print the RTL revision and any uncommitted change under rtl/")
    log = commands.add_parser("log", help="write the runs log")
    log.add_argument("--title", required=True)
    log.add_argument("--signoff", required=True, help="folder of the sign-off outputs")
    log.add_argument("--steps", required=True)
    log.add_argument("--synth-log", required=True)
    log.add_argument("--pnr-synth-log", required=True)
    log.add_argument("--route-logs", required=True)
    log.add_argument("--out", required=True)
    args = parser.parse_args()
    try:
        if args.command == "rtl":
            print(rtl_state())
            return 0
        return write_log(args)
    except (LogError, subprocess.CalledProcessError) as error:
        print(f"signoff-log: FAIL ({error})")
        return 1


if __name__ == "__main__":
    sys.exit(main())
