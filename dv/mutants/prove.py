#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design, on a copy of the committed tree."""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

EQUIV = os.path.join(run.ROOT, "dv", "mutants", "equiv")
MODULE = re.compile(r"^(\s*module\s+)(\w+)", re.M)

# read_slang has no $onehot, so the staged RTL spells it with $countones, in both copies
ONEHOT = re.compile(r"\$onehot\(([^()]*)\)")


def proof_file(ident):
    """The row's miter (ROW.sby) or its Yosys equivalence script (ROW.ys), if it has one."""
    for suffix in (".sby", ".ys"):
        path = os.path.join(EQUIV, ident + suffix)
        if os.path.exists(path):
            return path
    return None


def stage(row, dest):
    """Copy the tree and write the row's file again beside itself, mutated and renamed."""
    run.make_copy(dest)
    path, index = run.locate(dest, row)
    if path is None:
        return None
    original = open(path).read()
    if not run.apply(dest, row):
        return None
    mutated = open(path).read()
    open(path, "w").write(original)
    name = MODULE.search(mutated).group(2)
    mutant = os.path.splitext(path)[0] + "_mutant.sv"
    open(mutant, "w").write(MODULE.sub(lambda match: match.group(1) + name + "_mutant", mutated, count=1))

    # Spell $onehot for the reader in every RTL file of the copy
    for folder, _, names in os.walk(os.path.join(dest, "rtl")):
        for file_name in names:
            if file_name.endswith((".sv", ".svh")):
                source = os.path.join(folder, file_name)
                text = open(source).read()
                if ONEHOT.search(text):
                    open(source, "w").write(ONEHOT.sub(r"($countones(\1) == 1)", text))
    shutil.copytree(EQUIV, os.path.join(dest, "dv", "mutants", "equiv"), dirs_exist_ok=True)
    shutil.copy(proof_file(row["id"]), dest)
    return os.path.relpath(mutant, dest), index + 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(run.ROOT, "build", "mutants", "equiv"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    rows = {row["id"]: row for row in csv.DictReader(open(run.TABLE))}
    failures = 0
    for ident in args.ids:
        if ident not in rows or proof_file(ident) is None:
            print(f"prove: {ident} has no row or no proof in {os.path.relpath(EQUIV, run.ROOT)}")
            failures += 1
            continue

        # Stage the design and the mutated copy side by side
        dest = os.path.join(args.build, ident)
        staged = stage(rows[ident], dest)
        if staged is None:
            print(f"prove: {ident} line gone")
            failures += 1
            continue
        print(f"prove: {ident} mutated at line {staged[1]}, copy in {staged[0]}", flush=True)

        # Run the miter in SymbiYosys, or the equivalence script in Yosys, which must end
        # with every paired net proven
        start = time.time()
        config = os.path.basename(proof_file(ident))
        miter = config.endswith(".sby")
        command = ["sby", "-f", config] if miter else ["yosys", "-q", "-l", "yosys.log", "-s", config]
        try:
            result = subprocess.run(command, cwd=dest, capture_output=True, text=True, timeout=args.timeout)
            log = result.stdout + result.stderr
            if not miter:
                log += run.read(os.path.join(dest, "yosys.log"))
            passed = "DONE (PASS" in log if miter else " are proven and 0 are unproven" in log
            status = "PASS" if result.returncode == 0 and passed else "FAIL"
        except subprocess.TimeoutExpired:
            log, status = "", "TIMEOUT"
        open(os.path.join(dest, "prove.log"), "w").write(log)
        print(f"prove: {ident} {status} after {time.time() - start:.0f} s", flush=True)
        failures += 0 if status == "PASS" else 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
