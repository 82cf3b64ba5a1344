#!/usr/bin/env python3
# Gated share net check

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

NAME = "share-check"
TOP = "igp_top"
RESET = "i_rst_n"
DEFINES = {"SYNTHESIS"}
SAT_TIMEOUT = 120
YOSYS_TIMEOUT = 900


class CheckError(Exception):
    pass


# Print one whole line, so that lines of parallel checks do not mix
def say(text):
    sys.stdout.write(f"{NAME}: {text}\n")
    sys.stdout.flush()


# RTL reading

def read_file_list(path, defines):
    files = []
    for raw in Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+define+"):
            defines.update(word.split("=")[0] for word in line[8:].split("+") if word)
        elif line.startswith("-f "):
            files += read_file_list(line[3:].strip(), defines)
        elif line.startswith(("+", "-")):
            raise CheckError(f"unknown file list line '{line}' in {path}")
        else:
            files.append(line)
    return files


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def preprocess(text, defines):
    out = []
    stack = []
    for line in text.splitlines():
        word = re.match(r"\s*`(ifdef|ifndef|else|endif|elsif)\b\s*(\w*)", line)
        if word:
            kind, name = word.groups()
            if kind in ("ifdef", "ifndef"):
                stack.append((name in defines) == (kind == "ifdef"))
            elif kind == "else":
                stack[-1] = not stack[-1]
            elif kind == "endif":
                stack.pop()
            else:
                raise CheckError("`elsif is not read by this check")
            continue
        out.append(line if all(stack) else "")
    return "\n".join(out)


def read_rtl(flist):
    defines = set(DEFINES)
    files = read_file_list(flist, defines)
    modules = {}
    packages = []
    for name in files:
        text = preprocess(strip_comments(Path(name).read_text()), defines)
        for match in re.finditer(r"\bpackage\s+(\w+)\s*;(.*?)\bendpackage\b", text, re.S):
            packages.append((name, match.group(1), match.group(2)))
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.S):
            modules[match.group(1)] = match.group(2)
    return files, modules, packages


def package_value(packages, name, seen=()):
    for _, _, body in packages:
        match = re.search(rf"\b{name}\s*=\s*([^;,]+)[;,]", body)
        if match:
            return evaluate(packages, match.group(1), seen + (name,))
    raise CheckError(f"no package constant {name}")


def evaluate(packages, expr, seen=()):
    expr = re.sub(r"\b\d+'[dD](\d+)", r"\1", expr.strip())
    names = set(re.findall(r"[A-Za-z_]\w*", expr))
    for name in names:
        if name in seen:
            raise CheckError(f"constant {name} refers to itself")
        expr = re.sub(rf"\b{name}\b", str(package_value(packages, name, seen)), expr)
    if not re.fullmatch(r"[\d\s+\-*/()]+", expr):
        raise CheckError(f"cannot evaluate '{expr}'")
    return int(eval(expr.replace("/", "//")))


def find_instances(body, module):
    found = []
    for match in re.finditer(rf"\b{module}\s*(#\s*\()?", body):
        pos = match.end()
        if match.group(1):
            depth = 1
            while depth:
                depth += {"(": 1, ")": -1}.get(body[pos], 0)
                pos += 1
        name = re.match(r"\s*(\w+)\s*\(", body[pos:])
        if name:
            found.append(name.group(1))
    return found


def instance_paths(modules, target):
    if target == TOP:
        return [""]
    paths = []
    for parent, body in modules.items():
        for inst in find_instances(body, target):
            for path in instance_paths(modules, parent):
                paths.append(f"{path}.{inst}" if path else inst)
    return paths


def register_names(body):
    return set(re.findall(r"\b(\w+)\s*(?:\[[^\]]*\])?\s*<=", body)) - {"if"}


def always_ff_blocks(body):
    blocks = []
    for match in re.finditer(r"\balways_ff\b[^\n]*\bbegin\b", body):
        pos = match.end()
        depth = 1
        for word in re.finditer(r"\b(begin|end)\b", body[pos:]):
            depth += 1 if word.group(1) == "begin" else -1
            if depth == 0:
                blocks.append(body[pos:pos + word.start()])
                break
    return blocks


# Find the register that loads the gate beside a clear to zero
def loaded_gate(body, gate):
    for block in always_ff_blocks(body):
        if not re.search(rf"<=\s*{gate}\s*;", block):
            continue
        shape = re.fullmatch(r"\s*if\s*\((.*?)\)\s*begin(.*?)end\s*else\s*begin(.*?)end\s*", block, re.S)
        if not shape:
            raise CheckError(f"the register loading {gate} is not in a plain clear-else block")
        clear, cleared, loaded = shape.groups()
        if not re.search(rf"!\s*{RESET}\b", clear):
            raise CheckError(f"the clear of the register loading {gate} has no {RESET}")
        zeros = dict(re.findall(r"(\w+)\s*<=\s*([^;]+);", cleared))
        loads = dict(re.findall(r"(\w+)\s*<=\s*([^;]+);", loaded))
        hits = [reg for reg, value in loads.items() if value.strip() == gate]
        if len(hits) != 1 or zeros.get(hits[0], "").strip() not in ("'0", "1'b0", "0"):
            raise CheckError(f"the register loading {gate} is not cleared to zero beside its load")
        return hits[0]
    return None


# Collect the assignments that form the gate from registers of its module
def gate_expression(body, gate, packages):
    regs = register_names(body)
    lines = []
    leaves = {}
    todo = [gate]
    done = set()
    while todo:
        name = todo.pop()
        if name in done:
            continue
        done.add(name)
        assign = re.search(rf"\bassign\s+{name}\s*=\s*([^;]+);", body)
        if assign:
            lines.insert(0, f"  assign {name} = {assign.group(1).strip()};")
            for word in re.findall(r"(?<!')\b[A-Za-z_]\w*", assign.group(1)):
                if word not in done:
                    todo.append(word)
            continue
        if name != gate and any(re.search(rf"\b{name}\s*=", b) for _, _, b in packages):
            continue
        source = register_source(body, name, regs)
        if source is None:
            return None
        leaves[name] = (declaration(body, name), source)
    locals_ = [declaration(body, name) + f" {name};" for name in sorted(done - set(leaves) - {gate})
               if re.search(rf"\bassign\s+{name}\s*=", body)]
    return leaves, locals_, lines


# Name the register behind a signal, in its module or in an instance
def register_source(body, name, regs):
    if name in regs:
        return name
    port = re.search(rf"\.(\w+)\s*\(\s*{name}\s*\)", body)
    if not port:
        return None
    owner = body[:port.start()]
    inst = re.findall(r"\b(\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s+(\w+)\s*\(", owner)
    if not inst:
        return None
    module, instance = inst[-1]
    return module, instance, port.group(1)


def declaration(body, name):
    match = re.search(rf"^\s*([\w:]+(?:\s*\[[^\]]*\])*)\s+(?:\w+\s*,\s*)*{name}\s*[,;]", body, re.M)
    if not match:
        raise CheckError(f"no declaration of {name}")
    return match.group(1)


def derive_groups(flist):
    files, modules, packages = read_rtl(flist)
    groups = []
    for module, body in modules.items():
        keeps = re.findall(r"\(\*\s*keep\s*\*\)\s*logic\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;", body)
        if len(keeps) != len(re.findall(r"\(\*\s*keep\s*\*\)", body)):
            raise CheckError(f"{module}: a keep attribute stands on a declaration this check cannot read")
        gated = {}
        for _, net in keeps:
            assign = re.search(
                rf"\bassign\s+{net}\s*=\s*\{{\s*(\w+)\s*\{{\s*(\w+)\s*\}}\s*\}}\s*&", body)
            if assign:
                gated[net] = assign.groups()
        by_gate = {}
        for net, (width, gate) in gated.items():
            by_gate.setdefault(gate, []).append((net, evaluate(packages, width)))
        for gate, nets in sorted(by_gate.items()):
            if len(nets) != 2 or nets[0][1] != nets[1][1]:
                raise CheckError(f"{module}: gate {gate} does not gate one pair of equal nets")
            (share_a, width), (share_b, _) = sorted(nets)
            xor = [m for m in re.finditer(r"(\w+)\s*(?:<=|=)\s*(\w+)\s*\^\s*(\w+)\s*;", body)
                   if {m.group(2), m.group(3)} == {share_a, share_b}]
            if len(xor) != 1:
                raise CheckError(f"{module}: {share_a} and {share_b} meet in {len(xor)} XORs")
            target = xor[0].group(1)
            regs = register_names(body)
            if target not in regs:
                load = re.findall(rf"\b(\w+)\s*<=\s*{target}\s*;", body)
                if len(load) != 1:
                    raise CheckError(f"{module}: no single register loads {target}")
                target = load[0]
            paths = instance_paths(modules, module)
            if not paths:
                raise CheckError(f"{module} is not below {TOP}")
            form = gate_expression(body, gate, packages)
            loaded = None if form else loaded_gate(body, gate)
            if not form and not loaded:
                raise CheckError(f"{module}: {gate} is neither formed from registers nor loaded")
            for path in paths:
                groups.append({
                    "module": module, "path": path, "gate": gate, "width": width,
                    "shares": [share_a, share_b], "register": target,
                    "loaded": loaded, "expression": form,
                })
    return files, modules, packages, groups


# Map a gate leaf to its register below the module's path
def leaf_base(modules, leaf):
    if isinstance(leaf, str):
        return leaf
    module, instance, port = leaf
    body = modules.get(module)
    if body is None:
        raise CheckError(f"no module {module}")
    match = re.search(rf"\bassign\s+{port}\s*=\s*(\w+)\s*;", body)
    if not match or match.group(1) not in register_names(body):
        raise CheckError(f"{module}.{port} is not driven straight from a register")
    return f"{instance}.{match.group(1)}"


def module_header(body):
    head = body[:body.index("(")]
    return re.findall(r"\bimport\s+[\w:*]+\s*;", head)


# Write each register-formed gate as a module of its own
def write_gate_modules(groups, modules, out):
    text = []
    for index, group in enumerate(groups):
        if not group["expression"]:
            continue
        leaves, locals_, lines = group["expression"]
        body = modules[group["module"]]
        name = f"share_gate_{index}"
        group["gate_module"] = name
        group["leaves"] = {leaf: f"{group['path']}.{leaf_base(modules, source)}"
                           for leaf, (_, source) in leaves.items()}
        ports = [f"    input {decl} {leaf}," for leaf, (decl, _) in sorted(leaves.items())]
        text += [f"module {name}", *["  " + imp for imp in module_header(body)], "(", *ports,
                 f"    output logic {group['gate']}", ");", *["  " + d for d in locals_], *lines,
                 "endmodule", ""]
    out.write_text("\n".join(text))


# Liberty and netlist reading

# Read pin directions, and whether each cell is plain logic
def read_liberty(paths):
    cells = {}
    for path in paths:
        text = Path(path).read_text()
        starts = list(re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text))
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            block = text[match.end():end]
            pins = {}
            logic = not re.search(r"\b(ff|latch|statetable|ff_bank|latch_bank)\s*\(", block)
            heads = list(re.finditer(r"\b(pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", block))
            for pin_index, head in enumerate(heads):
                stop = heads[pin_index + 1].start() if pin_index + 1 < len(heads) else len(block)
                pin = block[head.end():stop]
                direction = re.search(r"\bdirection\s*:\s*\"?(\w+)", pin)
                if not direction:
                    raise CheckError(f"{path}: no direction for {match.group(1)}/{head.group(2)}")
                pins[head.group(2)] = direction.group(1)
                if direction.group(1) == "output" and not re.search(r"\bfunction\s*:", pin):
                    logic = False
            cells[match.group(1)] = {"pins": pins, "logic": logic}
    return cells


ESCAPED = r"\\\S+"
PLAIN = r"[A-Za-z_][\w$]*"
CONST = r"\d*'[bBhHdD][0-9a-fA-FxXzZ_]+"


class Netlist:
    def __init__(self, path, cells):
        self.path = path
        self.text = Path(path).read_text()
        self.vectors = {}
        self.escaped = set()
        self.declared = set()
        self.drivers = {}
        self.loads = {}
        self.instances = []
        self.parse(cells)

    def key(self, token):
        if token.startswith("\\"):
            self.escaped.add(token[1:])
            return token[1:]
        return token

    def expand(self, expr):
        nets = []
        for token in re.findall(rf"{ESCAPED}|{CONST}|{PLAIN}\s*\[\s*\d+\s*\]|{PLAIN}|[{{}},]", expr):
            if token in "{},":
                continue
            if re.fullmatch(CONST, token):
                nets.append(None)
            elif token.startswith("\\"):
                nets.append(self.key(token))
            elif "[" in token:
                nets.append(re.sub(r"\s+", "", token))
            elif token in self.vectors:
                high, low = self.vectors[token]
                step = -1 if high >= low else 1
                nets += [f"{token}[{i}]" for i in range(high, low + step, step)]
            else:
                nets.append(token)
        return nets

    def parse(self, cells):
        text = re.sub(r"/\*.*?\*/", " ", self.text, flags=re.S)
        text = re.sub(r"(^|\s)//[^\n]*", " ", text)
        modules = re.findall(r"\bmodule\s+(\w+)", text)
        if modules != [TOP]:
            raise CheckError(f"{self.path}: expected the one module {TOP}, found {modules}")
        body = text[text.index("module"):text.rindex("endmodule")]
        statements = body.split(";")
        for statement in statements[1:]:
            statement = statement.strip()
            if not statement:
                continue
            word = statement.split(None, 1)[0]
            if word in ("input", "output", "inout", "wire", "reg", "tri", "supply0", "supply1"):
                self.declare(statement)
            elif word == "assign":
                match = re.fullmatch(rf"assign\s+(.+?)\s*=\s*(.+)", statement, re.S)
                if not match:
                    raise CheckError(f"{self.path}: cannot read '{statement[:80]}'")
                for lhs, rhs in zip(self.expand(match.group(1)), self.expand(match.group(2))):
                    self.drive(lhs, ("assign", rhs, None))
                    if rhs:
                        self.loads.setdefault(rhs, []).append(("assign", lhs))
            else:
                self.instance(statement, cells)

    def declare(self, statement):
        match = re.fullmatch(rf"\w+\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(.+)", statement, re.S)
        if not match:
            raise CheckError(f"{self.path}: cannot read '{statement[:80]}'")
        high, low, names = match.groups()
        for name in re.findall(rf"{ESCAPED}|{PLAIN}", names):
            name = self.key(name)
            self.declared.add(name)
            if high is not None:
                self.vectors[name] = (int(high), int(low))
                step = -1 if int(high) >= int(low) else 1
                self.declared.update(f"{name}[{i}]" for i in range(int(high), int(low) + step, step))

    def instance(self, statement, cells):
        match = re.fullmatch(rf"({PLAIN})\s+({ESCAPED}|{PLAIN})\s*\((.*)\)", statement, re.S)
        if not match:
            raise CheckError(f"{self.path}: cannot read '{statement[:80]}'")
        kind, name, pins = match.groups()
        if kind not in cells:
            raise CheckError(f"{self.path}: cell {kind} is not in the Liberty files")
        name = name[1:] if name.startswith("\\") else name
        index = len(self.instances)
        connections = {}
        pattern = r"\.(\w+)\s*\(\s*((?:[^()]|\\\S+)*?)\s*\)\s*(?:,|$)"
        if re.sub(pattern, "", pins.strip()).strip(", \n\t"):
            raise CheckError(f"{self.path}: cannot read the pins of {name}")
        for pin, expr in re.findall(pattern, pins.strip()):
            direction = cells[kind]["pins"].get(pin)
            if direction is None:
                raise CheckError(f"{self.path}: {kind} has no pin {pin}")
            nets = self.expand(expr) if expr else []
            connections[pin] = nets
            for net in nets:
                if net is None:
                    continue
                if direction == "output":
                    self.drive(net, ("cell", index, pin))
                else:
                    self.loads.setdefault(net, []).append(("cell", index))
        self.instances.append((kind, name, connections))

    def drive(self, net, source):
        if net in self.drivers:
            raise CheckError(f"{self.path}: net {net} has two drivers")
        self.drivers[net] = source

    def ref(self, net):
        return f"\\{net} " if net in self.escaped else net

    def driver_cell(self, net):
        seen = set()
        while net in self.drivers and net not in seen:
            seen.add(net)
            source = self.drivers[net]
            if source[0] == "cell":
                return source[1], source[2]
            net = source[1]
        return None

    # Collect the targets that a net reaches through logic
    def reaches(self, start, cells, targets):
        found = set()
        todo = [start]
        seen = {start}
        while todo:
            net = todo.pop()
            if net in targets:
                found.add(net)
            for load in self.loads.get(net, []):
                if load[0] == "assign":
                    nexts = [load[1]]
                else:
                    kind, _, connections = self.instances[load[1]]
                    if not cells[kind]["logic"]:
                        continue
                    nexts = [n for pin, nets in connections.items()
                             if cells[kind]["pins"][pin] == "output" for n in nets if n]
                for following in nexts:
                    if following not in seen:
                        seen.add(following)
                        todo.append(following)
        return found


# Netlist checks

# Index flip-flops by the register bit that names them. Instance names are used
# because the output net of a flip-flop inside a kept module may be renamed.
def register_index(netlist, cells):
    index = {}
    for number, (kind, name, _) in enumerate(netlist.instances):
        if not cells[kind]["logic"]:
            index.setdefault(name.split("$")[0], []).append(number)
    return index


# Get the data input and output of a register bit's flip-flop
def flop_pins(netlist, registers, bit):
    found = registers.get(bit, [])
    if len(found) != 1:
        return None
    kind, name, connections = netlist.instances[found[0]]
    if set(connections) - {"D", "Q", "Q_N", "CLK", "RESET_B", "SET_B"}:
        raise CheckError(f"flip-flop {name} ({kind}) has pins other than D, Q, clock and reset")
    data, out = connections.get("D", []), connections.get("Q", [])
    if len(data) != 1 or len(out) != 1 or data[0] is None or out[0] is None:
        return None
    return data[0], out[0]


def bit_names(base, width):
    return [base] if width == 1 else [f"{base}[{i}]" for i in range(width)]


def concat(netlist, nets):
    return "{" + ", ".join(netlist.ref(net) for net in reversed(nets)) + "}"


# Find one pair in a netlist and form its properties
def prepare_group(netlist, cells, registers, group, index):
    path, width = group["path"], group["width"]
    missing = []
    shares = []
    cuts = {}
    cut_lines = []
    name = f"share_{index}"
    for share, side in zip(group["shares"], "ab"):
        nets = [f"{path}.{share}[{i}]" for i in range(width)]
        # Route each net through a select between its driver and a free value, so one model
        # serves both the plain and the cut proofs
        cut_lines += [f"  wire [{width - 1}:0] {name}_drive_{side};", f"  wire [{width - 1}:0] {name}_free_{side};"]
        for bit, net in enumerate(nets):
            source = netlist.drivers.get(net)
            if net not in netlist.declared or source is None:
                missing.append(net)
            elif source[0] != "cell" or not cells[netlist.instances[source[1]][0]]["logic"]:
                missing.append(f"{net} (not driven by a logic cell)")
            else:
                cuts[(source[2], net)] = f"{name}_drive_{side}[{bit}]"
                cut_lines.append(f"  assign {netlist.ref(net)} = share_cut ? {name}_free_{side}[{bit}] : "
                                 f"{name}_drive_{side}[{bit}];")
        shares.append(nets)
    data, held = [], []
    for bit in bit_names(f"{path}.{group['register']}", width):
        pins = flop_pins(netlist, registers, bit)
        if pins is None:
            missing.append(f"flip-flop {bit}")
        else:
            data.append(pins[0])
            held.append(pins[1])
    gate_lines = []
    if group["loaded"]:
        pins = flop_pins(netlist, registers, f"{path}.{group['loaded']}")
        if pins is None:
            missing.append(f"flip-flop {path}.{group['loaded']}")
        else:
            gate_lines.append(f"  assign {name}_gate = {netlist.ref(pins[0])};")
    else:
        connections = []
        for leaf, base in sorted(group["leaves"].items()):
            bits = []
            for bit in bit_names(base, group["leaf_widths"][leaf]):
                pins = flop_pins(netlist, registers, bit)
                if pins is None:
                    missing.append(f"flip-flop {bit}")
                else:
                    bits.append(pins[1])
            connections.append(f".{leaf}({concat(netlist, bits)})")
        connections.append(f".{group['gate']}({name}_gate)")
        gate_lines.append(f"  {group['gate_module']} u_{name}_gate ({', '.join(connections)});")
    group["nets"] = shares
    group["cuts"] = cuts
    if missing:
        return missing, []
    lines = cut_lines + [
        f"  wire {name}_gate;",
        *gate_lines,
        f"  wire [{width - 1}:0] {name}_a = {concat(netlist, shares[0])};",
        f"  wire [{width - 1}:0] {name}_b = {concat(netlist, shares[1])};",
        f"  wire [{width - 1}:0] {name}_d = {concat(netlist, data)};",
        f"  wire [{width - 1}:0] {name}_q = {concat(netlist, held)};",
        f"  wire [{width - 1}:0] {name}_x = {name}_a ^ {name}_b;",
        f"  wire {name}_e = |{name}_d;",
        f"  wire [{2 * width - 1}:0] {name}_open = {{{name}_a, {name}_b}} & {{{2 * width}{{~{name}_gate}}}};",
        f"  wire {name}_open_any = |{name}_open;",
        f"  wire {name}_live = {name}_gate & (&{name}_a) & (&{name}_b);",
        f"  wire [{width - 1}:0] {name}_on = ({name}_d ^ ({name}_x & {{{width}{{{name}_e}}}})) & {{{width}{{{name}_gate}}}};",
        f"  wire {name}_on_any = |{name}_on;",
        f"  wire [{width - 1}:0] {name}_off = {name}_d & ~({name}_x | {name}_q) & {{{width}{{~{name}_gate}}}};",
        f"  wire {name}_off_any = |{name}_off;",
        f"  wire {name}_taken = {name}_gate & (&{name}_x) & (&{name}_d);",
        f"  wire {name}_idle = ~{name}_gate;",
        f"  wire {name}_cut = ~{name}_gate & (&{name}_a) & (&{name}_b);",
    ]
    return [], [line.replace("  wire ", "  (* keep *) wire ", 1) for line in lines]


PROOFS = [
    # step, cut, kind, reset value, constraint, proved signal, shown signal, words
    ("gate", 0, "prove", 1, None, "open_any", "open", "every net is 0 while the gate is off"),
    ("live", 0, "model", 1, "live", None, "gate", "every net can be 1 with the gate on"),
    ("idle", 0, "model", 1, "idle", None, "gate", "the gate can be off"),
    ("cut", 1, "model", 1, "cut", None, "gate", "the cut nets are free"),
    ("xor", 1, "prove", 1, None, "on_any", "on", "with the gate on, each register input is the XOR "
     "of its two nets under one common term"),
    ("hold", 1, "prove", 1, None, "off_any", "off", "with the gate off, a register input is 1 "
     "only where its XOR or its own value is"),
    ("reset", 1, "prove", 0, None, "e", "d", "in reset every register input is 0"),
    ("taken", 1, "model", 1, "taken", None, "gate", "the register can take the XOR of every bit"),
]


# Write the solver script for one netlist
def yosys_script(work, libs, gate_file, packages, netlist_copy, free_kinds, groups):
    lines = [f"read_liberty -lib {lib}" for lib in libs]
    lines.append(f"read_liberty -overwrite -ignore_miss_func {libs[-1]}")
    if gate_file:
        tops = " ".join(f"--top {g['gate_module']}" for g in groups if g.get("gate_module"))
        lines.append(f"read_slang -DSYNTHESIS {' '.join(packages)} {gate_file} {tops}")
    # Free the outputs of every state cell by deleting it, then keep the property cones
    lines += [
        f"read_verilog {netlist_copy}",
        f"hierarchy -check -top {TOP}",
        "proc",
        *[f"delete {TOP}/t:{kind}" for kind in sorted(free_kinds)],
        f"select -set cone {TOP}/w:share_* %ci*",
        f"delete {TOP}/t:* @cone %d",
        "flatten -noscopeinfo",
        "opt_clean",
        f"tee -q -o {work}/cells.txt stat",
    ]
    for group in groups:
        name = group["name"]
        for step, cut, kind, reset, constraint, signal, shown, _ in PROOFS:
            command = f"sat -timeout {SAT_TIMEOUT} -set share_cut {cut} -set {RESET} {reset}"
            if constraint:
                command += f" -set {name}_{constraint} 1"
            if signal:
                command += f" -prove {name}_{signal} 0"
            wires = [f"{TOP}/w:{name}_{item}" for item in (constraint, signal, shown) if item]
            command += f" -show {name}_{shown} " + " ".join(wires) + " %u" * (len(wires) - 1) + " %ci*"
            lines += [f"log SHARE-STEP {name} {step}", command]
    return lines


# Read each proof's verdict from the log
def run_proofs(log_text, groups):
    parts = re.split(r"^SHARE-STEP (\S+) (\S+)\s*$", log_text, flags=re.M)
    found = {}
    for index in range(1, len(parts) - 2, 3):
        found[(parts[index], parts[index + 1])] = parts[index + 2]
    results = {}
    for group in groups:
        for step, _, kind, *_ in PROOFS:
            text = found.get((group["name"], step))
            if text is None:
                results[(group["name"], step)] = ("undecided", "no solver output")
                continue
            if kind == "prove":
                if "SAT proof finished - no model found: SUCCESS!" in text:
                    results[(group["name"], step)] = ("pass", "")
                elif "SAT proof finished - model found: FAIL!" in text:
                    results[(group["name"], step)] = ("fail", shown_bits(text))
                else:
                    results[(group["name"], step)] = ("undecided", last_line(text))
            else:
                if "SAT solving finished - model found:" in text:
                    results[(group["name"], step)] = ("pass", "")
                elif "SAT solving finished - no model found." in text:
                    results[(group["name"], step)] = ("fail", "no such state")
                else:
                    results[(group["name"], step)] = ("undecided", last_line(text))
    return results


def shown_bits(text):
    for line in text.splitlines():
        match = re.match(r"\s*\\(share_\d+_\w+)\s+\S+\s+\S+\s+([01xX]+)\s*$", line)
        if match:
            return match.group(2)
    return ""


def last_line(text):
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    return lines[-1] if lines else "empty"


# Read the width of each gate leaf from the elaborated gate modules
def leaf_widths(groups, packages, gate_file, work):
    tops = [g["gate_module"] for g in groups if g.get("gate_module")]
    if not tops:
        return
    json_file = work / "gates.json"
    script = (f"read_slang -DSYNTHESIS {' '.join(packages)} {gate_file} "
              f"{' '.join('--top ' + top for top in tops)}; proc; write_json {json_file}")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "gates.log"), "-p", script],
                            capture_output=True, text=True)
    if result.returncode != 0 or not json_file.exists():
        raise CheckError(f"the gate modules do not elaborate (see {work / 'gates.log'})")
    modules = json.loads(json_file.read_text())["modules"]
    for group in groups:
        if group.get("gate_module"):
            ports = modules[group["gate_module"]]["ports"]
            group["leaf_widths"] = {leaf: len(ports[leaf]["bits"]) for leaf in group["leaves"]}


# Check one netlist
def check_netlist(label, path, cells, rtl_groups, work, libs, gate_file, packages):
    start = time.time()
    work.mkdir(parents=True, exist_ok=True)
    if not Path(path).is_file():
        say(f"{label}: FAIL (no netlist {path})")
        return False, 0
    say(f"{label}: reading {path}")
    netlist = Netlist(path, cells)
    registers = register_index(netlist, cells)
    free = [kind for kind, _, _ in netlist.instances if not cells[kind]["logic"]]
    say(f"{label}: {len(netlist.instances):,} cells, {len(free):,} of them flip-flops, latches, "
        f"clock gates or macros, whose outputs are left free")

    groups = []
    appended = []
    missing_all = []
    for index, rtl_group in enumerate(rtl_groups):
        group = dict(rtl_group, name=f"share_{index}")
        missing, lines = prepare_group(netlist, cells, registers, group, index)
        present = sum(1 for nets in group["nets"] for net in nets
                      if not any(m == net or m.startswith(net + " ") for m in missing))
        total = 2 * group["width"]
        say(f"{label}: {group['path']}: {present} of {total} nets of {' and '.join(group['shares'])} "
            f"present and driven by logic")
        for item in missing[:8]:
            say(f"{label}:   missing: {item}")
        if len(missing) > 8:
            say(f"{label}:   and {len(missing) - 8} more")
        missing_all += missing
        if not missing:
            groups.append(group)
            appended += lines

    # A gate taken with reset high covers reset only if reset reaches no share net
    targets = {net for group in groups for nets in group["nets"] for net in nets}
    tied = sorted(netlist.reaches(RESET, cells, targets))
    if tied:
        say(f"{label}: {len(tied)} share nets depend on {RESET}, so the gate cannot be taken with "
            f"{RESET} high (first {tied[0]})")

    results = {}
    if groups:
        netlist_copy = work / "netlist.v"
        text = cut_drivers(netlist, groups)
        end = text.rindex("endmodule")
        appended = ["  (* keep *) wire share_cut;"] + appended
        netlist_copy.write_text(text[:end] + "\n".join(appended) + "\n" + text[end:])
        script = yosys_script(work, libs, gate_file, packages, netlist_copy,
                              {kind for kind in free}, groups)
        (work / "check.ys").write_text("\n".join(script) + "\n")
        say(f"{label}: proving {len(groups) * len(PROOFS)} properties in yosys")
        try:
            run = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-s", str(work / "check.ys")],
                                 capture_output=True, text=True, timeout=YOSYS_TIMEOUT)
            log_text = (work / "yosys.log").read_text()
            if run.returncode != 0:
                say(f"{label}: yosys stopped: {last_line(run.stderr or log_text)}")
        except subprocess.TimeoutExpired:
            log_text = ""
            say(f"{label}: yosys did not finish within {YOSYS_TIMEOUT} s")
        results = run_proofs(log_text, groups)
        for group in groups:
            for step, *_, words in PROOFS:
                verdict, detail = results[(group["name"], step)]
                say(f"{label}: {group['path']}: {words}: {verdict}"
                    + (f" ({describe(group, step, detail)})" if detail else ""))

    passed = (not missing_all and not tied and len(groups) == len(rtl_groups)
              and all(verdict == "pass" for verdict, _ in results.values()))
    seconds = time.time() - start
    nets = sum(2 * g["width"] for g in rtl_groups)
    say(f"{label}: {'PASS' if passed else 'FAIL'} ({nets} nets, {seconds:.0f} s)")
    return passed, seconds


# Move each share net's driver onto its own net
def cut_drivers(netlist, groups):
    cuts = {key: value for group in groups for key, value in group["cuts"].items()}
    done = []

    def replace(match):
        pin, net = match.group(1), match.group(2)
        key = net[1:] if net.startswith("\\") else re.sub(r"\s+", "", net)
        if (pin, key) in cuts:
            done.append(key)
            return f".{pin}({cuts[(pin, key)]})"
        return match.group(0)

    text = re.sub(rf"\.(\w+)\s*\(\s*({ESCAPED}|{PLAIN}(?:\s*\[\s*\d+\s*\])?)\s*\)", replace, netlist.text)
    if sorted(done) != sorted(key for _, key in cuts):
        raise CheckError(f"{netlist.path}: the drivers of the share nets were not found once each")
    return text


# Name the nets or bits of a counterexample
def describe(group, step, detail):
    if not re.fullmatch(r"[01xX]+", detail):
        return detail
    bits = detail[::-1]
    width = group["width"]
    if step == "gate":
        nets = group["nets"][1] + group["nets"][0]
        hits = [nets[i] for i, bit in enumerate(bits) if bit == "1"]
    else:
        hits = [f"{group['path']}.{group['register']}[{i}]" for i, bit in enumerate(bits[:width]) if bit == "1"]
    shown = ", ".join(hits[:4]) + (f" and {len(hits) - 4} more" if len(hits) > 4 else "")
    return f"counterexample at {shown}" if hits else detail


def guarded_check(job):
    label = job[0]
    try:
        return check_netlist(*job)[0]
    except CheckError as error:
        say(f"{label}: FAIL ({error})")
        return False


def main():
    parser = argparse.ArgumentParser(description="Gated share nets in the netlists")
    parser.add_argument("--flist", required=True)
    parser.add_argument("--lib", action="append", required=True,
                        help="Liberty file, macros first and the standard cells last")
    parser.add_argument("--netlist", action="append", required=True, help="LABEL=PATH")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=1, help="netlists checked at once")
    args = parser.parse_args()

    start = time.time()
    if not shutil.which("yosys"):
        say("FAIL (yosys not found)")
        return 1
    work = Path(args.work)
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    try:
        files, modules, packages, groups = derive_groups(args.flist)
        if not groups:
            raise CheckError("no gated share nets in the RTL")
        package_files = [str(Path(name).resolve())
                         for name in sorted({name for name, _, _ in packages}, key=files.index)]
        gate_file = work / "gates.sv"
        write_gate_modules(groups, modules, gate_file)
        leaf_widths(groups, package_files, gate_file, work)
        total = sum(2 * g["width"] for g in groups)
        say(f"{len(groups)} gated share pairs in the RTL, {total} nets")
        for group in groups:
            if group["loaded"]:
                gate = f"the input of {group['loaded']} with {RESET} high"
            else:
                gate = "from " + ", ".join(sorted(group["leaves"]))
            say(f"  {group['path']}: {' and '.join(group['shares'])}, {group['width']} bits each, "
                f"gate {group['gate']} ({gate}), XOR into {group['register']}")
        cells = read_liberty(args.lib)
        jobs = []
        for item in args.netlist:
            label, _, path = item.partition("=")
            jobs.append((label, path, cells, groups, work / label, args.lib,
                         gate_file if gate_file.read_text() else None, package_files))
        with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            verdicts = list(pool.map(guarded_check, jobs))
    except CheckError as error:
        say(f"FAIL ({error})")
        return 1
    passed = all(verdicts)
    say(f"{'PASS' if passed else 'FAIL'} ({sum(verdicts)} of {len(verdicts)} netlists, "
        f"{total} nets each, {time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
