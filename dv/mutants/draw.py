#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and
half from datapath logic, and each fault comes from the fixed operator list below.
Existing rows are never changed: a later draw only adds rows. A draw can be limited
to some files or folders and to the lines changed since a revision.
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
    "keystream": "keystream",
    "vault": "top_policy",
    "common": "top_reconstruct",
    "pair": "pair",
    "top": "top_reconstruct",
    "pka": "pka",
}

# Generated constant tables, whose lines are never drawn
CONSTANT_TABLES = {"rtl/pka/igp_pka_rom.sv"}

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
PROPERTY = re.compile(r"^\s*(a_\w+\s*:|(assert|assume|cover)\s+property\b)")
ELABORATION = re.compile(r"^\s*\$(error|fatal)\s*\(")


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


def changed_lines(revision, paths):
    """Line numbers of the current files that differ from the revision, by file."""
    diff = subprocess.run(["git", "diff", "-U0", "--ignore-all-space", "--no-color", revision, "--"] + paths,
                          cwd=ROOT, capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first = int(hunk.group(1))
            length = 1 if hunk.group(2) is None else int(hunk.group(2))
            changed.setdefault(path, set()).update(range(first, first + length))
    return changed


def inside(path, places):
    """True if the path is one of the files or lies in one of the folders."""
    return any(path == place or path.startswith(place.rstrip("/") + "/") for place in places)


def candidates(places=None, changed=None):
    rows = []
    for unit in sorted(UNIT_TESTS):
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            if path in CONSTANT_TABLES:
                continue
            if places is not None and not inside(path, places):
                continue
            in_assert = False
            in_property = False
            lines = [text.rstrip("\n") for text in open(os.path.join(ROOT, path))]
            for number, text in enumerate(lines, start=1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "endif" in text:
                        in_assert = False
                    continue

                # Skip every line of an assertion outside the SYNTHESIS guard, up to its semicolon
                if in_property or PROPERTY.match(text):
                    in_property = not text.split("//")[0].rstrip().endswith(";")
                    continue

                # Skip an elaboration check, whose fault would only stop the build
                following = next((later for later in lines[number:] if later.strip()), "")
                if ELABORATION.search(following):
                    continue
                if changed is not None and number not in changed.get(path, ()):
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


def uncommitted(paths):
    """Files among the paths whose text differs from the committed tree."""
    out = subprocess.run(["git", "status", "--porcelain", "--"] + paths, cwd=ROOT, capture_output=True,
                         text=True, check=True).stdout
    return [line[3:] for line in out.splitlines()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control lines to draw, half of --count if not given")
    parser.add_argument("--seed-file", default=os.path.join(ROOT, "dv", "mutants", "random_source.txt"))
    parser.add_argument("--files", nargs="+", metavar="PATH", help="draw only from these RTL files or folders")
    parser.add_argument("--since", metavar="REV", help="draw only from lines changed since this revision")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="run the drawn rows of a unit, or of one RTL file, against this test "
                             "instead of its default")
    parser.add_argument("--list", action="store_true", help="print the pool and write nothing")
    args = parser.parse_args()

    # Check the per-unit and per-file tests before drawing
    tests = dict(UNIT_TESTS)
    file_tests = {}
    for choice in args.test:
        place, _, test = choice.partition("=")
        if place.endswith(".sv") and os.path.isfile(os.path.join(ROOT, place)) and test:
            file_tests[os.path.relpath(os.path.join(ROOT, place), ROOT)] = test
            continue
        if place not in UNIT_TESTS or not test:
            print(f"draw: bad --test {choice}, expected UNIT=TEST with a unit of {', '.join(sorted(UNIT_TESTS))}"
                  " or FILE=TEST with an RTL file")
            return 1
        tests[place] = test

    # Find the files and lines the draw may take
    places = None
    if args.files is not None:
        places = [os.path.relpath(os.path.abspath(place), ROOT) for place in args.files]
    changed = None
    if args.since is not None:
        changed = changed_lines(args.since, places or ["rtl"])
        print(f"draw: {sum(len(lines) for lines in changed.values())} lines changed since {args.since}")

    # Runs apply rows to the committed tree, so a restricted draw reads only committed text
    if places is not None or changed is not None:
        dirty = uncommitted(places or ["rtl"])
        if dirty:
            print(f"draw: commit these files first: {' '.join(dirty)}")
            return 1

    existing = []
    if os.path.exists(TABLE):
        existing = list(csv.DictReader(open(TABLE)))
    taken = {(row["file"], int(row["line"])) for row in existing}
    taken_text = {(row["file"], row["old"]) for row in existing}

    pool = [row for row in candidates(places, changed)
            if (row[2], row[3]) not in taken and (row[2], row[4].strip()) not in taken_text]
    control = [row for row in pool if row[1] == "control"]
    data = [row for row in pool if row[1] == "data"]
    if args.list:
        for unit, kind, path, number, old, new in pool:
            print(f"draw: {kind:7} {path}:{number}: {old.strip()}")
        print(f"draw: {len(control)} control and {len(data)} data lines")
        return 0

    # Say so when a pool is short, because shuf then draws all it holds
    half = args.count // 2 if args.control is None else args.control
    if half > len(control):
        print(f"draw: only {len(control)} control lines for {half} control rows")
    if args.count - half > len(data):
        print(f"draw: only {len(data)} data lines for {args.count - half} data rows")
    picked = shuf_pick(control, half, args.seed_file) + shuf_pick(data, args.count - half, args.seed_file)
    print(f"draw: {len(control)} control and {len(data)} data lines, {len(picked)} drawn")

    next_id = 1 + max([int(row["id"][1:]) for row in existing], default=0)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        for unit, kind, path, number, old, new in picked:
            test = file_tests.get(path, tests[unit])
            writer.writerow({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": old.strip(), "new": new.strip(), "test": test})
            print(f"draw: M{next_id:02d} {kind} {path}:{number} against {test}")
            next_id += 1
    print(f"draw: table has {next_id - 1} rows")

if __name__ == "__main__":
    sys.exit(main())
