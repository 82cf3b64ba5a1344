#!/usr/bin/env python3
# Formal proof runner

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"

# read_slang has no $onehot, so the staged copy of the RTL spells it with $countones
ONEHOT = re.compile(r"\$onehot\(([^()]*)\)")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def stage_sources(stage):
    """Copy rtl/ and formal/ into the stage folder, keeping the repository layout."""
    if stage.exists():
        shutil.rmtree(stage)
    for path in sorted((ROOT / "rtl").rglob("*")):
        if path.is_dir():
            continue
        target = stage / path.relative_to(ROOT)
        target.parent.mkdir(parents=True, exist_ok=True)
        if path.suffix in (".sv", ".svh", ".v"):
            text = path.read_text()
            target.write_text(ONEHOT.sub(r"($countones(\1) == 1)", text))
        else:
            shutil.copy2(path, target)
    shutil.copytree(FORMAL, stage / "formal", ignore=shutil.ignore_patterns("__pycache__"))


def sby_output(args, cwd):
    result = subprocess.run(["sby"] + args, cwd=cwd, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(result.stderr.strip() or result.stdout.strip())
    return result.stdout


def read_settings(config):
    """Mode, engine and depth of one task from its resolved configuration."""
    section = None
    mode = "?"
    depth = None
    engines = []
    for raw in config.splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            section = match.group(1)
            continue
        if section == "options":
            words = line.split()
            if words[0] == "mode" and len(words) > 1:
                mode = words[1]
            if words[0] == "depth" and len(words) > 1:
                depth = words[1]
        elif section == "engines":
            engines.append(line)
    engine = engines[0] if len(engines) == 1 else " | ".join(engines) or "?"
    # SBY's default depth is 20. PDR and other unbounded engines take none.
    depth = depth or "20"
    if engine.startswith("smtbmc") and mode == "prove":
        bound = f"k-induction {depth}"
    elif mode in ("bmc", "cover"):
        bound = f"depth {depth}"
    else:
        bound = "unbounded"
    return mode, engine, bound


def find_jobs(stage):
    """One job per proof task or Yosys script, and a failure for each folder with neither."""
    jobs = []
    missing = []
    for folder in sorted(p for p in (stage / "formal").iterdir() if p.is_dir()):
        if folder.name.startswith((".", "_")):
            continue
        sby = folder / f"{folder.name}.sby"
        # A folder without a proof file runs NAME.ys, or one NAME_TASK.ys per task.
        # Its other scripts hold steps that the tasks share.
        scripts = sorted(p for p in folder.glob("*.ys")
                         if p.stem == folder.name or p.stem.startswith(f"{folder.name}_"))
        if not sby.exists() and scripts:
            for script in scripts:
                task = script.stem[len(folder.name) + 1:]
                name = f"{folder.name}:{task}" if task else folder.name
                jobs.append((name, script, None, ("script", "yosys", "structural")))
            continue
        if not sby.exists():
            missing.append(folder.name)
            continue
        relative = str(sby.relative_to(stage))
        tasks = sby_output(["--dumptasks", relative], stage).split()
        for task in tasks or [None]:
            name = folder.name if task is None else f"{folder.name}:{task}"
            config = sby_output(["--dumpcfg", relative] + ([task] if task else []), stage)
            jobs.append((name, sby, task, read_settings(config)))
    return jobs, missing


def run_job(job, build, timeout):
    name, source, task, (mode, engine, bound) = job
    workdir = build / name.replace(":", "_")
    if workdir.exists():
        shutil.rmtree(workdir)
    log_path = build / f"{name.replace(':', '_')}.log"
    # Paths in a proof are relative to the repository root, which the stage copies
    cwd = source.parent.parent.parent
    if mode == "script":
        # A script fails on its first select or sat assertion
        command = ["yosys", "-q", "-l", str(log_path.with_suffix(".yosys.log")), "-s", str(source)]
    else:
        command = ["sby", "-f", "-d", str(workdir), str(source.relative_to(cwd))]
        command += [task] if task else []
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
            status_file = workdir / "status"
            if mode == "script":
                result = "PASS" if returncode == 0 else "FAIL"
            elif status_file.exists() and status_file.read_text().split():
                result = status_file.read_text().split()[0]
            else:
                result = "ERROR"
        except subprocess.TimeoutExpired:
            # Stop the whole process group, solvers included
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            result = "TIMEOUT"
    seconds = time.monotonic() - start
    say(f"formal: {name:<24} {mode:<6} {engine:<16} {bound:<15} {result} ({seconds:.0f} s)")
    return name, result


def main():
    parser = argparse.ArgumentParser(description="Run every formal proof")
    parser.add_argument("--build", required=True, help="build folder for the proofs")
    parser.add_argument("--jobs", type=int, default=2, help="proofs run at once")
    parser.add_argument("--timeout", type=int, default=180, help="wall-clock seconds per proof")
    parser.add_argument("--only", default="", help="comma-separated proof folders to run")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        say("formal: FAIL (sby not found)")
        return 1

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    stage = build / "src"
    say(f"formal: staging sources in {stage}")
    stage_sources(stage)

    try:
        jobs, missing = find_jobs(stage)
    except RuntimeError as error:
        say(f"formal: FAIL (cannot read a proof: {error})")
        return 1
    if args.only:
        wanted = set(args.only.split(","))
        jobs = [job for job in jobs if job[0].split(":")[0] in wanted]
        missing = [name for name in missing if name in wanted]
    for name in missing:
        say(f"formal: {name:<24} MISSING (no {name}.sby)")
    if not jobs:
        say("formal: FAIL (no proof found)")
        return 1

    # Start the Yosys scripts first, as the cone check takes longest
    jobs.sort(key=lambda job: job[3][0] != "script")
    say(f"formal: {len(jobs)} proofs, {args.jobs} at once, {args.timeout} s each")
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_job, job, build, args.timeout) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    passed = sum(1 for _, result in results if result == "PASS")
    failed = len(results) - passed + len(missing)
    say(f"formal: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
