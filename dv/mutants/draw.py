#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and
half from datapath logic, and each fault comes from the fixed operator list below.
Existing rows are never changed: a later draw only adds rows.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Unit folders and the test that runs each unit's mutants
UNIT_TESTS = {
    "regs": "regs",
    "alert": "regs",
    "puf": "enroll",
    "enroll": "enroll",
    "encoder": "encoder",
    "helper": "helper",
    "rmdec": "rmdec",
    "rsdec": "rsdec",
    "gmd": "gmd",
    "keccak": "keccak",
    "vault": "top_policy",
    "common": "top_reconstruct",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

# Control logic: decisions, FSM state, counters and handshakes
CONTROL = re.compile(r"\b(if|case)\b|==|!=|\b\w*(state|fsm|count|cnt|index|done|valid|ready|busy|"
                     r"req|ack|gnt|start|clear|last|first|wait|timeout|_en)\w*\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|"
                  r"assert|assume|cover|property|endproperty|a_\w+\s*:|function|endfunction|task|"
                  r"endtask|end|begin|else\s*$|default|for\s*\()")


def mutate(text):
    """First operator that applies to the code part of the line."""
    code = text.split("//")[0]
    # Skip the non-blocking assignment arrow itself when looking for <=
    for old, new in OPERATORS:
        search = code
        if old == "<=":
            search = re.sub(r"^\s*[\w\[\]\.:]+\s*<=", lambda m: " " * len(m.group(0)), code)
        pos = search.find(old)
        if pos < 0:
            continue
        return code[:pos] + new + code[pos + len(old):] + text[len(code):]
    return None


def candidates():
    rows = []
    for unit in sorted(UNIT_TESTS):
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            in_assert = False
            for number, text in enumerate(open(os.path.join(ROOT, path)), start=1):
                text = text.rstrip("\n")
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "endif" in text:
                        in_assert = False
                    continue
                if SKIP.match(text) or not text.strip():
                    continue
                new = mutate(text)
                if new is None or new == text:
                    continue
                kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
                rows.append((unit, kind, path, number, text, new))
    return rows


def shuf_pick(items, count, seed_file):
    """Pick count items with shuf and a fixed random source."""
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control lines to draw, half of --count if not given")
    parser.add_argument("--seed-file", default=os.path.join(ROOT, "dv", "mutants", "random_source.txt"))
    args = parser.parse_args()

    existing = []
    if os.path.exists(TABLE):
        existing = list(csv.DictReader(open(TABLE)))
    taken = {(row["file"], int(row["line"])) for row in existing}

    pool = [row for row in candidates() if (row[2], row[3]) not in taken]
    control = [row for row in pool if row[1] == "control"]
    data = [row for row in pool if row[1] == "data"]
    half = args.count // 2 if args.control is None else args.control
    picked = shuf_pick(control, half, args.seed_file) + shuf_pick(data, args.count - half, args.seed_file)
    print(f"draw: {len(control)} control and {len(data)} data lines, {len(picked)} drawn")

    next_id = 1 + max([int(row["id"][1:]) for row in existing], default=0)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for unit, kind, path, number, old, new in picked:
            writer.writerow({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": old.strip(), "new": new.strip(),
                             "test": UNIT_TESTS[unit]})
            next_id += 1
    print(f"draw: table has {next_id - 1} rows")


if __name__ == "__main__":
    sys.exit(main())
