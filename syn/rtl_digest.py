#!/usr/bin/env python3
"""Digest of the RTL behind a netlist, written at synthesis and checked before equivalence."""

import argparse
import hashlib
import re
import sys
from pathlib import Path


class DigestError(Exception):
    pass


def sha256(path):
    if not path.is_file():
        raise DigestError(f"missing {path}")
    return hashlib.sha256(path.read_bytes()).hexdigest()


def read_file_list(path, lists, sources):
    """Follow a file list as synthesis does: -f nests a list, +define+ sets a macro."""
    if path in lists:
        raise DigestError(f"{path} is read twice")
    if not path.is_file():
        raise DigestError(f"missing file list {path}")
    lists.append(path)
    for line in path.read_text().splitlines():
        line = re.sub(r"(//|#).*$", "", line).strip()
        if not line or line.startswith("+define+"):
            continue
        nested = re.match(r"^-[fF]\s+(\S+)$", line)
        if nested:
            read_file_list(Path(nested.group(1)), lists, sources)
        elif line[0] in "-+":
            raise DigestError(f"cannot follow '{line}' in {path}")
        else:
            sources.append(Path(line))


def digest(file_list):
    """Lines of kind, path and sum for every file list and source, in the order read."""
    lists = []
    sources = []
    read_file_list(Path(file_list), lists, sources)
    entries = []
    for path in sources:
        if "`include" in path.read_text(errors="replace"):
            raise DigestError(f"{path} includes another file, which the digest does not follow")
    for kind, paths in (("list", lists), ("source", sources)):
        entries.extend((kind, str(path), sha256(path)) for path in paths)
    return entries


def read_record(path):
    if not path.is_file():
        raise DigestError(f"no RTL digest {path}; run synthesis again")
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.match(r"^([0-9a-f]{64})  (list|source|netlist) (\S+)$", line)
        if not match:
            raise DigestError(f"cannot parse line {number} of {path}")
        entries.append((match.group(2), match.group(3), match.group(1)))
    if not any(kind == "source" for kind, _, _ in entries):
        raise DigestError(f"{path} names no source")
    return entries


def write(args):
    entries = digest(args.flist)
    if args.read:
        read_by_synthesis = []
        for line in Path(args.read).read_text().splitlines():
            kind, _, path = line.partition(" ")
            read_by_synthesis.append((kind, path))
        listed = [(kind, path) for kind, path, _ in entries]
        if read_by_synthesis != listed:
            raise DigestError(f"synthesis read other files than {args.flist} names ({args.read})")
    if args.netlist:
        entries.append(("netlist", args.netlist, sha256(Path(args.netlist))))
    with open(args.out, "w") as handle:
        for kind, path, total in entries:
            handle.write(f"{total}  {kind} {path}\n")
    sources = sum(1 for kind, _, _ in entries if kind == "source")
    print(f"{args.name}: RTL digest of {sources} sources written to {args.out}")


def check(args):
    recorded = read_record(Path(args.record))
    tree = digest(args.flist)
    differences = []
    recorded_files = {(kind, path): total for kind, path, total in recorded if kind != "netlist"}
    tree_files = {(kind, path): total for kind, path, total in tree}
    for key, total in recorded_files.items():
        if key not in tree_files:
            differences.append(f"{key[1]} was read by synthesis and is no longer listed")
        elif tree_files[key] != total:
            differences.append(f"{key[1]} has changed since synthesis")
    for key in tree_files:
        if key not in recorded_files:
            differences.append(f"{key[1]} is listed now and was not read by synthesis")
    if args.netlist:
        netlists = [total for kind, _, total in recorded if kind == "netlist"]
        if not netlists:
            differences.append(f"{args.record} holds no netlist sum")
        elif sha256(Path(args.netlist)) != netlists[0]:
            differences.append(f"{args.netlist} is not the netlist that the digest was written for")
    if differences:
        for difference in differences:
            print(f"{args.name}: {difference}")
        print(f"{args.name}: FAIL (the netlist was not synthesized from the RTL in the tree; "
              "run synthesis and layout again)")
        return 1
    sources = sum(1 for kind, _, _ in tree if kind == "source")
    print(f"{args.name}: the {sources} sources and {len(tree) - sources} file lists match the digest")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", required=True)
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("write")
    writer.add_argument("--flist", required=True)
    writer.add_argument("--out", required=True)
    writer.add_argument("--read", help="the files that synthesis says it read")
    writer.add_argument("--netlist")
    checker = commands.add_parser("check")
    checker.add_argument("--flist", required=True)
    checker.add_argument("--record", required=True)
    checker.add_argument("--netlist")
    args = parser.parse_args()
    try:
        if args.command == "write":
            write(args)
            return 0
        return check(args)
    except DigestError as error:
        print(f"{args.name}: FAIL ({error})")
        return 1


if __name__ == "__main__":
    sys.exit(main())
