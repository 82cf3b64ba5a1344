#!/usr/bin/env python3
"""Merge Verilator coverage data and judge it against the coverage targets."""
import argparse
import collections
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
from flatten_f import expand  # noqa: E402

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def shipped_files(flist):
    files = []
    expand(ROOT, flist, set(), files)
    return {os.path.relpath(path, ROOT) for path in files if not path.startswith(("+", "-"))}


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise ValueError(f"field without value: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_dat(path):
    # Return (fields, count) for every point of one data file
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = LINE_RE.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood")
            try:
                fields = parse_key(match.group(1))
            except ValueError as error:
                fail(f"{path}:{number}: {error}")
            points.append((fields, int(match.group(2))))
    return points


def relative(path):
    full = os.path.realpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    return os.path.relpath(full, ROOT)


def squash(text):
    return " ".join(text.split())


class Exclusions:
    """One exclusion a line: file | [anchor >>] source text | kind | reason.

    The source text names the first line that contains it, after the first line that
    contains the anchor if one is given. The kind is the Verilator point kind at that
    line (if, else, elsif, case, block, cond_then, cond_else), or 'function' for every
    point up to the next endfunction, or 'ifndef' for every point up to the next endif.
    A file of '*' applies a function or ifndef rule to every region of every file.
    """

    RANGE_END = {"function": "endfunction", "ifndef": "`endif"}

    def __init__(self, path):
        self.rules = []
        self.sources = {}
        with open(path) as handle:
            for number, raw in enumerate(handle, 1):
                line = raw.strip()
                if not line or line.startswith("#"):
                    continue
                parts = [part.strip() for part in line.split("|")]
                if len(parts) != 4 or not all(parts):
                    fail(f"{path}:{number}: expected 'file | source text | kind | reason'")
                where = f"{path}:{number}"
                name, text, kind, reason = parts
                rule = {"where": where, "file": name, "text": text, "kind": kind,
                        "reason": reason, "hits": 0, "ranges": {}}
                if name == "*":
                    if kind not in self.RANGE_END or ">>" in text:
                        fail(f"{where}: a rule for every file takes a plain function or ifndef")
                else:
                    rule["ranges"][name] = [self.locate(where, name, text, kind)]
                self.rules.append(rule)

    def source(self, name):
        if name not in self.sources:
            path = os.path.join(ROOT, name)
            if not os.path.exists(path):
                fail(f"excluded file {name} not found")
            with open(path) as handle:
                self.sources[name] = [squash(line) for line in handle]
        return self.sources[name]

    def find(self, lines, text, start):
        for index in range(start, len(lines)):
            if text in lines[index]:
                return index
        return None

    def locate(self, where, name, text, kind):
        lines = self.source(name)
        start = 0
        if ">>" in text:
            anchor, text = (squash(part) for part in text.split(">>", 1))
            start = self.find(lines, anchor, 0)
            if start is None:
                fail(f"{where}: anchor not found in {name}")
        index = self.find(lines, squash(text), start)
        if index is None:
            fail(f"{where}: source text not found in {name}")
        last = index
        if kind in self.RANGE_END:
            last = self.find(lines, self.RANGE_END[kind], index)
            if last is None:
                fail(f"{where}: no {self.RANGE_END[kind]} after the source text")
        return index + 1, last + 1

    def every_range(self, name, text, kind):
        # Every region of one file that starts on a line with the text
        lines = self.source(name)
        ranges = []
        index = self.find(lines, squash(text), 0)
        while index is not None:
            last = self.find(lines, self.RANGE_END[kind], index)
            if last is None:
                break
            ranges.append((index + 1, last + 1))
            index = self.find(lines, squash(text), last + 1)
        return ranges

    def match(self, name, fields):
        line = int(fields["l"])
        for rule in self.rules:
            if rule["file"] not in (name, "*"):
                continue
            if name not in rule["ranges"]:
                rule["ranges"][name] = self.every_range(name, rule["text"], rule["kind"])
            if not any(first <= line <= last for first, last in rule["ranges"][name]):
                continue
            if rule["kind"] in self.RANGE_END or rule["kind"] == fields.get("o"):
                rule["hits"] += 1
                return rule
        return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-dir", action="append", default=[],
                        help="folders whose cover points and covergroups are judged")
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--annotate")
    parser.add_argument("runs", nargs="+", help="test=path/to/coverage.dat")
    args = parser.parse_args()

    ok = True
    files = shipped_files(args.flist)
    exclusions = Exclusions(args.exclusions)

    # Check every run passed and left its data
    paths = []
    for run in args.runs:
        test, path = run.split("=", 1)
        result = os.path.join(args.results, f"vlt-{test}")
        status = open(result).read().strip() if os.path.exists(result) else "missing"
        if status != "0":
            print(f"coverage: {test}: run failed ({status})")
            ok = False
        if not os.path.exists(path):
            print(f"coverage: {test}: no coverage data")
            ok = False
            continue
        print(f"coverage: {test}: reading {path}")
        paths.append(path)
    if not paths:
        fail("no coverage data")

    # Merge with the simulator's own tool, then read the merged file
    print(f"coverage: merging {len(paths)} files into {args.merged}")
    try:
        merge = subprocess.run([args.verilator_coverage, "--write", args.merged] + paths,
                               capture_output=True, text=True)
    except OSError as error:
        fail(f"cannot run {args.verilator_coverage}: {error}")
    if merge.returncode != 0 or not os.path.exists(args.merged):
        print(merge.stdout + merge.stderr)
        fail("verilator_coverage could not merge the data")
    if args.annotate:
        subprocess.run([args.verilator_coverage, "--annotate", args.annotate, args.merged],
                       capture_output=True, text=True)

    # Fold every instance of a source point into one point
    code = collections.defaultdict(int)
    code_fields = {}
    covers = collections.defaultdict(int)
    for fields, count in read_dat(args.merged):
        kind = fields.get("t")
        if "f" not in fields or kind is None:
            fail(f"point without file or type: {fields}")
        name = relative(fields["f"])
        if kind in ("line", "branch"):
            if name not in files:
                continue
            key = (name, kind, fields["l"], fields.get("n", ""), fields.get("o", ""))
            code[key] += count
            code_fields[key] = fields
        elif kind in ("user", "covergroup"):
            if not any(name.startswith(folder.rstrip("/") + "/") for folder in args.cover_dir):
                continue
            label = fields.get("o") if kind == "user" else fields.get("h", "").split(".", 1)[-1]
            group = fields.get("page", "").split("/", 1)[-1]
            key = (name, int(fields["l"]), group, label)
            covers[key] += count
        else:
            fail(f"unknown point type {kind}")
    if not code:
        fail("no line or branch point of the shipped files in the data")

    # Tally lines and branches per unit folder
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    excluded = 0
    misses = []
    for key, count in sorted(code.items()):
        name, kind = key[0], key[1]
        if exclusions.match(name, code_fields[key]):
            excluded += 1
            continue
        unit = name.split("/")[1] if name.count("/") >= 2 else name
        units[unit][kind][1] += 1
        if count > 0:
            units[unit][kind][0] += 1
        else:
            misses.append(f"{name}:{key[2]} {kind} {key[4]}")

    print(f"coverage: {excluded} points excluded")
    for rule in exclusions.rules:
        print(f"coverage:   {rule['hits']:>3} in {rule['file']}: {rule['text']} ({rule['kind']})")
        if rule["hits"] == 0:
            print(f"coverage: exclusion {rule['where']} matches no point")
            ok = False

    print(f"coverage: {'unit':<10} {'lines':>16} {'branches':>16}")
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        cells = []
        for kind in ("line", "branch"):
            hit, count = units[unit][kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append(f"{hit:>5}/{count:<5} {percent(hit, count):5.1f}%")
        print(f"coverage: {unit:<10} {cells[0]:>16} {cells[1]:>16}")
    cells = [f"{total[k][0]:>5}/{total[k][1]:<5} {percent(*total[k]):5.1f}%" for k in ("line", "branch")]
    print(f"coverage: {'block':<10} {cells[0]:>16} {cells[1]:>16}")

    if misses:
        print(f"coverage: {len(misses)} points never reached")
        for miss in misses:
            print(f"coverage:   {miss}")

    for kind, label in (("line", "lines"), ("branch", "branches")):
        figure = percent(*total[kind])
        if figure < args.min:
            print(f"coverage: {label} {figure:.1f}% below {args.min:.0f}%")
            ok = False

    # Every cover point and covergroup bin must be hit at least once
    if not covers:
        print("coverage: no cover point in the data")
        ok = False
    unhit = 0
    for key in sorted(covers):
        name, line, group, label = key
        state = "hit" if covers[key] else "MISSED"
        unhit += covers[key] == 0
        print(f"coverage: cover {group}.{label} ({name}:{line}) {covers[key]} {state}")
    print(f"coverage: {len(covers) - unhit} of {len(covers)} cover points hit")
    if unhit:
        ok = False

    print("coverage: passed" if ok else "coverage: FAILED")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
