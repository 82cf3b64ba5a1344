#!/usr/bin/env python3
"""Lint each shipped build with Verilator -Wall and slang."""
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
from flatten_f import expand  # noqa: E402

# Each shipped build: file list, top module, parameter overrides
BUILDS = [
    ("rtl/igp.f", "igp_top", []),
    ("rtl/rmdec/rmdec.f", "igp_rm_dec", ["M=4", "VALUE_W=8", "MARGIN_BITS=7"]),
    ("rtl/gmd/gmd.f", "igp_gmd", ["M=4", "POLY=19", "N=12", "T=2", "TRIALS=3", "ERASE_STEP=2"]),
    ("rtl/pair/pair.f", "igp_dec_pair", []),
    (
        "rtl/pair/pair.f",
        "igp_dec_pair",
        ["M=4", "VALUE_W=8", "MARGIN_BITS=7", "FIELD_W=4", "POLY=19", "N=12", "T=2", "TRIALS=3",
         "ERASE_STEP=2", "INDEX_W=4"],
    ),
]


def flat_list(flist, out_path):
    files = []
    expand(ROOT, flist, set(), files)
    with open(out_path, "w") as handle:
        handle.write("\n".join(files) + "\n")


def run(cmd, log_path):
    with open(log_path, "w") as log:
        result = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT, cwd=ROOT)
    text = open(log_path).read()
    return result.returncode, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--build", default="build/lint")
    parser.add_argument("lists", nargs="*")
    args = parser.parse_args()
    os.makedirs(os.path.join(ROOT, args.build), exist_ok=True)
    waivers = os.path.join(ROOT, "rtl", "lint", "waivers.vlt")

    failures = 0
    for flist, top, params in BUILDS:
        if not os.path.exists(os.path.join(ROOT, flist)):
            print(f"lint: {flist} missing")
            failures += 1
            continue
        tag = f"{top}_{'_'.join(params)}" if params else top
        flat = os.path.join(ROOT, args.build, f"{tag}.f")
        flat_list(flist, flat)

        # Verilator, every warning enabled
        cmd = [args.verilator, "--lint-only", "-Wall", "--top-module", top]
        cmd += [f"-G{p}" for p in params]
        if os.path.exists(waivers):
            cmd.append(waivers)
        cmd += ["-f", flat]
        code, text = run(cmd, os.path.join(ROOT, args.build, f"{tag}.verilator.log"))
        noisy = [line for line in text.splitlines() if line.startswith("%")]
        if code != 0 or noisy:
            print(f"lint: verilator {tag}: FAIL")
            print("\n".join(noisy[:40]))
            failures += 1
        else:
            print(f"lint: verilator {tag}: clean")

        # slang
        # slang with its extra warning group
        cmd = [args.slang, "--top", top, "-Wextra"]
        cmd += [f"-G{p}" for p in params]
        cmd += ["-f", flat]
        code, text = run(cmd, os.path.join(ROOT, args.build, f"{tag}.slang.log"))
        noisy = [line for line in text.splitlines() if "warning:" in line or "error:" in line]
        if code != 0 or noisy:
            print(f"lint: slang {tag}: FAIL")
            print("\n".join(noisy[:40]))
            failures += 1
        else:
            print(f"lint: slang {tag}: clean")

    print(f"lint: {failures} failing check(s)")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
