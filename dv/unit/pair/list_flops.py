#!/usr/bin/env python3
"""List every flip-flop bit of a unit and write the testbench's flip include."""
import argparse
import collections
import json
import math
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))

from flatten_f import expand  # noqa: E402

RANGE = re.compile(r"\[(-?\d+):(-?\d+)\]|\[(\d+)\]")
PORT = re.compile(r"^[io]_")


def run(command, log):
    print(f"list_flops: {' '.join(command[:3])} ...", flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        sys.exit(f"list_flops: FAIL, {command[0]} exited {result.returncode}, see {log}")


def ranges(text):
    """Return the [left, right] pairs of a dimension string, [N] as [0, N-1]."""
    out = []
    for match in RANGE.finditer(text):
        if match.group(3) is not None:
            out.append((0, int(match.group(3)) - 1))
        else:
            out.append((int(match.group(1)), int(match.group(2))))
    return out


def size(pair):
    return abs(pair[0] - pair[1]) + 1


# Registers named by the syntax tree

def ast_registers(ast, top):
    """Variables written in an always_ff, by hierarchical path below the top."""
    def root_symbol(expr):
        while isinstance(expr, dict) and expr.get("kind") != "NamedValue":
            expr = expr.get("value") or expr.get("operand") or expr.get("left")
        return expr.get("symbol") if isinstance(expr, dict) else None

    def assignments(node, written):
        if isinstance(node, dict):
            if node.get("kind") == "Assignment" and node.get("isNonBlocking"):
                symbol = root_symbol(node.get("left"))
                if symbol:
                    written.add(symbol.split()[0])
            for value in node.values():
                assignments(value, written)
        elif isinstance(node, list):
            for value in node:
                assignments(value, written)

    # Index every instance body, since instances of one module may share a body
    bodies = {}

    def index(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[str(node["addr"])] = node
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    cache = {}

    def body_registers(body):
        """Registers of one instance body, named relative to it."""
        key = str(body["addr"])
        if key in cache:
            return cache[key]
        scope = {"variables": {}, "written": set(), "nested": {}}
        walk(body.get("members"), [], scope)
        result = {}
        for addr in scope["written"]:
            if addr in scope["variables"]:
                name, vtype = scope["variables"][addr]
                result[name] = vtype
        result.update(scope["nested"])
        cache[key] = result
        return result

    def walk(node, path, scope):
        if isinstance(node, dict):
            kind = node.get("kind")
            if kind == "Instance":
                body = node.get("body")
                if isinstance(body, str):
                    body = bodies[body.split()[0]]
                for name, vtype in body_registers(body).items():
                    scope["nested"][".".join(path + [node["name"], name])] = vtype
                return
            if kind == "GenerateBlockArray":
                start = int(node.get("initialExpression", {}).get("constant", "0"))
                for member in node.get("members", []):
                    if member.get("kind") == "GenerateBlock" and not member.get("isUninstantiated"):
                        label = f"{node['name']}[{start + member['constructIndex']}]"
                        walk(member.get("members"), path + [label], scope)
                return
            if kind == "GenerateBlock":
                if node.get("isUninstantiated"):
                    return
                walk(node.get("members"), path + ([node["name"]] if node.get("name") else []), scope)
                return
            if kind == "Variable":
                scope["variables"][str(node["addr"])] = (".".join(path + [node["name"]]),
                                                         node.get("type", ""))
            if kind == "ProceduralBlock" and node.get("procedureKind") == "AlwaysFF":
                assignments(node, scope["written"])
            for value in node.values():
                walk(value, path, scope)
        elif isinstance(node, list):
            for value in node:
                walk(value, path, scope)

    index(ast)
    tops = [b for b in bodies.values() if b.get("name") == top]
    if not tops:
        sys.exit(f"list_flops: FAIL, no body of {top} in the syntax tree")
    return body_registers(tops[0])


# Flip-flops found by elaboration

def dff_bits(netlist, top):
    """Bits of every flip-flop output, by register name, from the flattened netlist."""
    module = netlist["modules"][top]
    aliases = collections.defaultdict(list)
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                aliases[bit].append((name, index))

    def preference(alias):
        name = alias[0]
        leaf = name.split(".")[-1]
        return (bool(PORT.match(leaf)), not leaf.endswith(("_r", "_q")), -name.count("."), len(name))

    registers = collections.defaultdict(set)
    cell_types = collections.Counter()
    unnamed = 0
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind.startswith("$mem"):
            sys.exit(f"list_flops: FAIL, memory cell {cell['parameters'].get('MEMID')} is not handled")
        if "dlatch" in kind:
            sys.exit("list_flops: FAIL, a latch in the unit")
        if "dff" not in kind.lower():
            continue
        # Flops that hold $past for an assertion are not in the product
        if cell_name.startswith("$past"):
            continue
        cell_types[kind] += 1
        for bit in cell["connections"]["Q"]:
            names = aliases.get(bit)
            if not names:
                unnamed += 1
                continue
            name, index = min(names, key=preference)
            registers[name].add(index)
    return registers, cell_types, unnamed


# Flip include

def layout(name, vtype, bits):
    """Unpacked and packed dimensions of a register, with the element width."""
    base, _, unpacked_text = vtype.partition("$")
    unpacked = ranges(unpacked_text)
    elements = math.prod(size(r) for r in unpacked) if unpacked else 1
    if bits % elements:
        sys.exit(f"list_flops: FAIL, {name}: {bits} flop bits over {elements} elements")
    width = bits // elements
    packed = ranges(base) if re.match(r"^(logic|bit|reg)\b", base.strip()) else []
    declared = math.prod(size(r) for r in packed) if packed else None
    if declared is not None and declared != width:
        sys.exit(f"list_flops: FAIL, {name}: type {vtype} holds {declared} bits per element, "
                 f"elaboration found {width}")
    scalar = re.fullmatch(r"(logic|bit|reg)( signed)?", base.strip()) is not None
    if not packed and not scalar:
        packed = [(width - 1, 0)]
    return unpacked, packed, width, elements


def index_terms(dims, variable):
    """Index expressions that select flat offset variable from dimensions dims."""
    terms = []
    stride = 1
    for left, right in reversed(dims):
        count = size((left, right))
        offset = f"(({variable} / {stride}) % {count})" if stride > 1 else f"({variable} % {count})"
        if left >= right:
            terms.append(f"[{right} + {offset}]")
        else:
            terms.append(f"[{left} + {offset}]")
        stride *= count
    return "".join(reversed(terms))


def partner_of(name, names):
    for a, b in (("u_rm_a.", "u_rm_b."), ("u_gmd_a.", "u_gmd_b."), ("u_check_a.", "u_check_b."),
                 ("level_a_r", "level_b_r"), ("pass_a_r", "pass_b_r")):
        for x, y in ((a, b), (b, a)):
            if name.startswith(x) and name.replace(x, y, 1) in names:
                return names.index(name.replace(x, y, 1))
    return -1


def scope_of(name):
    return name.rsplit(".", 1)[0] if "." in name else ""


def write_include(path, entries, macro):
    names = [e["name"] for e in entries]
    scopes = sorted({scope_of(n) for n in names})
    max_width = max(e["width"] for e in entries)
    lines = [
        "// Flip targets, generated by list_flops.py from the elaborated RTL",
        "",
        f"localparam int unsigned FLIP_REGISTERS = {len(entries)};",
        f"localparam int unsigned FLIP_BITS = {sum(e['bits'] for e in entries)};",
        f"localparam int unsigned FLIP_ELEMENTS = {sum(e['elements'] for e in entries)};",
        f"localparam int unsigned FLIP_ELEMENT_MAX = {max_width};",
        "",
        "string flip_name[FLIP_REGISTERS] = '{",
        ",\n".join(f'    "{n}"' for n in names),
        "};",
        "int unsigned flip_bits[FLIP_REGISTERS] = '{" + ", ".join(str(e["bits"]) for e in entries) + "};",
        "int unsigned flip_width[FLIP_REGISTERS] = '{" + ", ".join(str(e["width"]) for e in entries) + "};",
        "int unsigned flip_first[FLIP_REGISTERS] = '{" + ", ".join(str(e["first"]) for e in entries) + "};",
        "int flip_partner[FLIP_REGISTERS] = '{" + ", ".join(str(partner_of(n, names)) for n in names) + "};",
        f"localparam int unsigned FLIP_SCOPES = {len(scopes)};",
        "int unsigned flip_scope[FLIP_REGISTERS] = '{" + ", ".join(
            str(scopes.index(scope_of(n))) for n in names) + "};",
        "",
        "task automatic flip_bit(int unsigned target, int unsigned position);",
        "  int unsigned element;",
        "  int unsigned offset;",
        "  element = position / flip_width[target];",
        "  offset = position % flip_width[target];",
        "  case (target)",
    ]
    for i, e in enumerate(entries):
        target = (f"`{macro}.{e['name']}" + index_terms(e["unpacked"], "element") if e["has_unpacked"]
                  else f"`{macro}.{e['name']}")
        target += index_terms(e["packed"], "offset")
        lines.append(f"    {i}: {target} = ~{target};")
    lines += [
        "    default: $fatal(1, \"flip: no register %0d\", target);",
        "  endcase",
        "endtask",
        "",
        "function automatic logic [FLIP_ELEMENT_MAX-1:0] element_value(int unsigned target, "
        "int unsigned element);",
        "  case (target)",
    ]
    for i, e in enumerate(entries):
        target = f"`{macro}.{e['name']}"
        if e["has_unpacked"]:
            target += index_terms(e["unpacked"], "element")
        lines.append(f"    {i}: return FLIP_ELEMENT_MAX'({target});")
    lines += [
        "    default: return '0;",
        "  endcase",
        "endfunction",
        "",
        "task automatic element_write(int unsigned target, int unsigned element, "
        "logic [FLIP_ELEMENT_MAX-1:0] value);",
        "  case (target)",
    ]
    for i, e in enumerate(entries):
        target = f"`{macro}.{e['name']}"
        if e["has_unpacked"]:
            target += index_terms(e["unpacked"], "element")
        source = "value[0]" if e["width"] == 1 and not e["packed"] else f"value[{e['width'] - 1}:0]"
        lines.append(f"    {i}: {target} = {source};")
    lines += [
        "    default: ;",
        "  endcase",
        "endtask",
        "",
        "function automatic int unsigned declared_bits(int unsigned target);",
        "  case (target)",
    ]
    for i, e in enumerate(entries):
        lines.append(f"    {i}: return $bits(`{macro}.{e['name']});")
    lines += [
        "    default: return 0;",
        "  endcase",
        "endfunction",
        "",
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def synth_copies(path):
    """Register bits and flip-flops of each decoder copy from a synthesis log."""
    copies = {}
    instances = {}
    outside = None
    for line in open(path):
        match = re.search(r"copy (\w+) \(([^)]*)\): [\d,]+ cells, ([\d,]+) flip-flops", line)
        if match:
            instances[match.group(1)] = match.group(2).split()
            copies.setdefault(match.group(1), {})["flops"] = int(match.group(3).replace(",", ""))
        match = re.search(r"register bits of copy (\w+): (.*)$", line)
        if match:
            counts = re.findall(r"(\d[\d,]*) [a-z]+", match.group(2))
            copies.setdefault(match.group(1), {})["bits"] = sum(int(c.replace(",", "")) for c in counts)
        match = re.search(r"outside the copies: [\d,]+ cells, ([\d,]+) flip-flops", line)
        if match:
            outside = int(match.group(1).replace(",", ""))
    if not copies or any("bits" not in c or "flops" not in c for c in copies.values()):
        sys.exit(f"list_flops: FAIL, {path} has no complete copy report")
    return copies, instances, outside


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flist", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--macro", default="FLIP_DUT", help="macro that names the instance in the testbench")
    parser.add_argument("--synth-report", help="synthesis log with the register bits of each decoder copy")
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--slang", default="slang")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    files = []
    for flist in args.flist:
        expand(ROOT, flist, set(), files)
    sources = os.path.join(args.out, "flops_files.f")
    with open(sources, "w") as handle:
        handle.write("\n".join(files) + "\n")

    # Elaborate with both tools
    netlist_path = os.path.join(args.out, "flops.json")
    ast_path = os.path.join(args.out, "flops_ast.json")
    run([args.yosys, "-q", "-p",
         f"read_slang -D SYNTHESIS -F {sources} --top {args.top}; proc; opt_clean; "
         f"write_json {netlist_path}"], os.path.join(args.out, "flops_yosys.log"))
    run([args.slang, "-q", "-D", "SYNTHESIS", "-F", sources, "--top", args.top,
         "--ast-json", ast_path], os.path.join(args.out, "flops_slang.log"))

    netlist = json.load(open(netlist_path))
    flops, cell_types, unnamed = dff_bits(netlist, args.top)
    registers = ast_registers(json.load(open(ast_path)), args.top)
    total = sum(len(bits) for bits in flops.values())
    print(f"list_flops: {args.top}: {total} flop bits in {sum(cell_types.values())} cells "
          f"({', '.join(f'{k} {v}' for k, v in sorted(cell_types.items()))}), "
          f"{len(registers)} registers written in always_ff", flush=True)

    # Every flop bit must belong to a listed register and the other way round
    problems = []
    if unnamed:
        problems.append(f"{unnamed} flop bits without a name")
    for name in sorted(set(flops) - set(registers)):
        problems.append(f"flop bits of {name} ({len(flops[name])}) belong to no always_ff register")
    for name in sorted(set(registers) - set(flops)):
        problems.append(f"register {name} has no flop bits")

    entries = []
    first = 0
    for name in sorted(set(flops) & set(registers)):
        bits = flops[name]
        if bits != set(range(len(bits))):
            problems.append(f"{name}: flop bits are not a whole register")
        unpacked, packed, width, elements = layout(name, registers[name], len(bits))
        entries.append(dict(name=name, bits=len(bits), width=width, elements=elements, first=first,
                            unpacked=unpacked, packed=packed, has_unpacked=bool(unpacked)))
        first += elements

    listed = sum(e["bits"] for e in entries)
    if listed != total:
        problems.append(f"the list holds {listed} bits, elaboration counts {total}")
    # Each copy's register bits in synthesis, whatever their fate, are the bits listed here
    compared = False
    if args.synth_report:
        if not os.path.exists(args.synth_report):
            sys.exit(f"list_flops: FAIL, no synthesis report {args.synth_report}")
        copies, instances, outside = synth_copies(args.synth_report)
        inside = 0
        for copy, counts in sorted(copies.items()):
            prefixes = [name.split(".", 1)[1] + "." if "." in name else name + "." for name in instances[copy]]
            listed_copy = sum(e["bits"] for e in entries if e["name"].startswith(tuple(prefixes)))
            inside += listed_copy
            print(f"list_flops: copy {copy}: {listed_copy} bits listed, synthesis records {counts['bits']} "
                  f"register bits and keeps {counts['flops']} flip-flops")
            if listed_copy != counts["bits"]:
                problems.append(f"copy {copy}: {listed_copy} bits listed, synthesis records {counts['bits']}")

        # Synthesis may drop a constant flop outside the copies, but never add one
        if outside is not None:
            print(f"list_flops: outside the copies: {listed - inside} bits listed, synthesis keeps {outside} "
                  f"flip-flops")
            if outside > listed - inside:
                problems.append(f"synthesis keeps {outside} flip-flops outside the copies, "
                                f"the list holds {listed - inside} bits")
        compared = True

    with open(os.path.join(args.out, "flops.txt"), "w") as handle:
        for e in entries:
            handle.write(f"{e['name']} {e['bits']} {e['elements']}x{e['width']}\n")
    write_include(os.path.join(args.out, "flip_targets.svh"), entries, args.macro)

    for line in problems:
        print(f"list_flops: {line}")
    if problems:
        sys.exit(f"list_flops: FAIL, {len(problems)} problems")
    groups = collections.Counter(e["name"].split(".")[0] if "." in e["name"] else "(own)" for e in entries)
    print("list_flops: bits by instance: " + ", ".join(
        f"{g} {sum(e['bits'] for e in entries if (e['name'].split('.')[0] if '.' in e['name'] else '(own)') == g)}"
        for g in sorted(groups)))
    print(f"list_flops: PASS, {len(entries)} registers, {listed} bits"
          + (", synthesis agrees" if compared else ", no synthesis report given"))


if __name__ == "__main__":
    main()
