#!/usr/bin/env python3
"""Run each mutant of the table against its test, on a copy of the tree.

A mutant is killed only when its test builds and then fails (a check, an assertion
or the testbench's cycle watchdog). A build error or a wall-clock time-out kills
nothing. Each row runs its test in the team's simulator first, which needs no build,
and counts as killed there only when a check failed in simulation time; any other
ending runs the test in Verilator, as before. The copy is removed after its run and
the row's logs are kept as ROW.log beside results.csv. A row that survives both and
has a proof in equiv/ counts as equivalent only when prove.py passes it on the same tree.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "enabled.txt")
EQUIV = os.path.join(ROOT, "dv", "mutants", "equiv")


def make_copy(dest):
    """Copy the committed tree, so work in progress never leaks into a run."""
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", dest], input=archive.stdout, check=True)


def locate(dest, row):
    """File and line index of the row's text, following moved lines."""
    path = os.path.join(dest, row["file"])
    if os.path.exists(path):
        lines = open(path).read().split("\n")
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            return path, index
        # Follow a line that edits above it have moved, if its text is still unique
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) == 1:
            return path, matches[0]
        if matches:
            return None, None
    # Follow a line that a module split moved to another file of the same unit folder
    folder = os.path.dirname(path)
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        other = os.path.join(folder, name)
        for number, text in enumerate(open(other).read().split("\n")):
            if text.strip() == row["old"]:
                found.append((other, number))
    if len(found) == 1:
        return found[0]
    return None, None


def apply(dest, row):
    path, index = locate(dest, row)
    if path is None:
        return False
    lines = open(path).read().split("\n")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    if os.path.relpath(path, dest) != row["file"]:
        print(f"mutants: {row['id']} followed to {os.path.relpath(path, dest)}", flush=True)
    return True


def save_log(build_root, ident, parts, head=100, tail=100):
    """Keep the start and end of each log of one row beside the results, then the copy can go."""
    with open(os.path.join(build_root, f"{ident}.log"), "w") as handle:
        for title, text in parts:
            lines = text.split("\n")
            if len(lines) > head + tail:
                lines = lines[:head] + [f"... {len(lines) - head - tail} lines left out ..."] + lines[-tail:]
            handle.write(f"===== {title}\n" + "\n".join(lines) + "\n")


def read(path):
    return open(path, errors="replace").read() if os.path.exists(path) else ""


def run_one(row, build_root, python, timeout, keep):
    """Outcome of one row: killed in the simulator or in Verilator, survived, or no kill."""
    dest = os.path.join(build_root, row["id"])
    make_copy(dest)
    if not apply(dest, row):
        shutil.rmtree(dest, ignore_errors=True)
        return "line gone", ""
    test = row["test"]
    env = dict(os.environ)
    base = ["make", "--no-print-directory", "-C", dest, f"PYTHON={python}", "BUILD=build"]
    logs = []
    outcome, where = None, ""
    try:
        gen = subprocess.run(base + [f"gen-{test}"], capture_output=True, text=True, timeout=timeout, env=env)
        logs.append(("gen", gen.stdout + gen.stderr))
        if gen.returncode != 0:
            outcome = "no build"
        else:
            # The team's simulator first: it needs no build. Only a check that failed
            # in simulation time counts; anything else goes on to Verilator.
            try:
                sim = subprocess.run(base + [f"sim-{test}"], capture_output=True, text=True,
                                     timeout=timeout, env=env)
                sim_log = os.path.join(dest, "build", test, "sim.log")
                logs.append(("simulator", read(sim_log)))
                judged = subprocess.run([python, os.path.join(ROOT, "tools", "sim_verdict.py"), sim_log,
                                         str(sim.returncode)], capture_output=True, text=True)
                logs.append(("simulator verdict", judged.stdout))
                if judged.returncode == 0:
                    outcome, where = "killed", "simulator"
            except subprocess.TimeoutExpired:
                logs.append(("simulator", "wall-clock time-out"))
            if outcome is None:
                build = subprocess.run(base + [f"vbuild-{test}"], capture_output=True, text=True,
                                       timeout=timeout, env=env)
                logs.append(("Verilator shared build", build.stdout + build.stderr))
                if build.returncode != 0:
                    outcome = "no build"
                else:
                    result = subprocess.run(base + [f"vlt-{test}"], capture_output=True, text=True,
                                            timeout=timeout, env=env)
                    log = result.stdout + result.stderr
                    logs.append(("Verilator", log + read(os.path.join(dest, "build", test, "vlt.log"))))
                    if "FAIL (build)" in log or "FAIL (shared build" in log:
                        outcome = "no build"
                    elif result.returncode != 0:
                        outcome, where = "killed", "Verilator"
                    else:
                        outcome = "survived"
    except subprocess.TimeoutExpired:
        outcome = "time-out"

    # A survivor with a proof in equiv/ counts only once its proof passes on this tree
    if outcome == "survived" and any(os.path.exists(os.path.join(EQUIV, row["id"] + suffix))
                                     for suffix in (".sby", ".ys")):
        try:
            proof = subprocess.run([python, os.path.join(ROOT, "dv", "mutants", "prove.py"), "--build",
                                    os.path.join(build_root, "equiv"), row["id"]], capture_output=True,
                                   text=True, timeout=timeout)
            logs.append(("proof", proof.stdout + proof.stderr))
            if proof.returncode == 0:
                outcome = "proved equivalent"
        except subprocess.TimeoutExpired:
            logs.append(("proof", "wall-clock time-out"))
    save_log(build_root, row["id"], logs)
    if not keep:
        shutil.rmtree(dest, ignore_errors=True)
    return outcome, where


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")),
                        help="rows run at once, JOBS from the environment or make if not given")
    parser.add_argument("--check", action="store_true", help="only find each row's line in the committed tree")
    parser.add_argument("--keep", action="store_true", help="keep each row's copy of the tree after its run")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    if not os.path.exists(TABLE):
        print("mutants: no table")
        return 1
    rows = list(csv.DictReader(open(TABLE)))
    enabled = set()
    if os.path.exists(ENABLED):
        enabled = {line.split("#")[0].strip() for line in open(ENABLED)} - {""}
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in enabled]
    if not rows:
        print("mutants: no rows enabled")
        return 1

    os.makedirs(args.build, exist_ok=True)
    if args.check:
        dest = os.path.join(args.build, "check")
        make_copy(dest)
        gone = 0
        moved = 0
        for row in rows:
            path, index = locate(dest, row)
            where = f"{os.path.relpath(path, dest)}:{index + 1}" if path else "line gone"
            gone += 0 if path else 1

            # Name the rows found only by following their text, so the table can catch up
            if path and where != f"{row['file']}:{row['line']}":
                moved += 1
                where += f" (table says {row['file']}:{row['line']})"
            print(f"mutants: {row['id']} {where}")
        print(f"mutants: {len(rows) - gone} rows found, {moved} of them away from their line, {gone} gone")
        return 1 if gone else 0

    failures = 0
    results = []
    for row in rows:
        print(f"mutants: {row['id']} {row['file']}:{row['line']} against {row['test']}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, args.build, args.python, args.timeout, args.keep),
                                 rows))
    for row, (outcome, where) in zip(rows, outcomes):
        waived = row.get("waiver", "").strip()
        ok = outcome in ("killed", "proved equivalent") or (outcome == "survived" and waived)
        failures += 0 if ok else 1
        results.append((row["id"], outcome, where))
        note = f" (waived: {waived})" if waived and outcome == "survived" else ""
        note += f" in {where}" if where else ""
        print(f"mutants: {row['id']} {outcome}{note}", flush=True)

    with open(os.path.join(args.build, "results.csv"), "w") as handle:
        for ident, outcome, where in results:
            handle.write(f"{ident},{outcome},{where}\n")
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    proved = sum(1 for _, outcome, _ in results if outcome == "proved equivalent")
    waived = len(results) - killed - proved - failures
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived, {failures} not caught")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
