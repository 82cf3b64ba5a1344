#!/usr/bin/env python3
"""Check that sw/igp_regs.h, the shared package and the register tables agree."""
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
HEADER = os.path.join(ROOT, "sw", "igp_regs.h")
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "igp_pkg.sv")
SPEC = os.path.join(ROOT, "doc", "interface.rst")

# Registers whose content column is a list of named fields
FIELD_REGISTERS = ["STATUS", "INTR_STATE", "CMD", "RESULT", "HEALTH_HW", "ALERT_CAUSE", "VAULT_STATUS",
                   "AGE_CTRL", "RO_CTRL", "RO_THRESH_LO", "RO_THRESH_HI"]

# Registers with one field, whose header mask is IGP_<name>_MASK
SINGLE_FIELD_REGISTERS = ["PWR_TIMEOUT", "PWR_SETTLE", "PWR_OFF", "HEALTH_STUCK", "RO_WINDOW_MIN",
                          "RO_WINDOW_MAX"]

# Package field widths of the RO registers, by register and field
RO_FIELD_WIDTHS = [("RO_CTRL", "GATE", "RO_GATE_W"), ("RO_CTRL", "CLASS0_MAX", "RO_CLASS0_W"),
                   ("RO_THRESH_LO", "T1", "RO_THRESH_W"), ("RO_THRESH_LO", "T2", "RO_THRESH_W"),
                   ("RO_THRESH_HI", "T3", "RO_THRESH_W")]

# Fraction bits of the RO thresholds and count window
RO_FRACTION_BITS = 16


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def equal(self, what, actual, expected):
        if actual == expected:
            self.passed += 1
        else:
            self.failed += 1
            print(f"  MISMATCH {what}: {fmt(actual)} != {fmt(expected)}")


def fmt(value):
    return hex(value) if isinstance(value, int) else repr(value)


def parse_list_tables(text):
    """Return every RST list-table as a list of rows, each a list of cell strings."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
                line = lines[index]
                stripped = line.strip()
                if stripped.startswith("* - "):
                    rows.append([stripped[4:]])
                elif stripped == "* -":
                    rows.append([""])
                elif stripped.startswith("- ") and rows:
                    rows[-1].append(stripped[2:])
                elif stripped == "-" and rows:
                    rows[-1].append("")
                elif stripped and rows and not stripped.startswith(":"):
                    rows[-1][-1] += " " + stripped
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


def find_table(tables, header):
    for rows in tables:
        if rows and [cell.strip() for cell in rows[0]] == header:
            return rows[1:]
    raise SystemExit(f"check_header: no table with columns {header} in the specification")


def parse_int(text):
    text = text.strip().replace("_", "")
    return int(text, 0)


def parse_sv_literal(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        return int(match.group(3), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def parse_package(path):
    text = open(path).read()
    values = {}
    for match in re.finditer(r"localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", text):
        value = parse_sv_literal(match.group(2))
        if value is not None:
            values[match.group(1)] = value
    for match in re.finditer(r"\b((?:OP|ST|INTR|RECOV|FATAL)_\w+)\s*=\s*(\d+'[hdb][0-9a-fA-F_]+|\d+)",
                             text):
        values[match.group(1)] = parse_sv_literal(match.group(2))
    return values


def parse_header(path):
    text = open(path).read().replace("\\\n", " ")
    raw = {}
    for match in re.finditer(r"^#define\s+(\w+)(\(?)([^\n]*)$", text, re.MULTILINE):
        if match.group(2):
            continue
        raw[match.group(1)] = match.group(3).strip()

    values = {}

    def evaluate(name, depth=0):
        if name in values:
            return values[name]
        if depth > 20:
            raise SystemExit(f"check_header: macro {name} does not resolve")
        body = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b", r"\1", raw[name])

        def substitute(match):
            word = match.group(0)
            if word in raw:
                return str(evaluate(word, depth + 1))
            raise SystemExit(f"check_header: unknown name {word} in {name}")

        body = re.sub(r"\b[A-Za-z_]\w*\b", substitute, body)
        if not re.fullmatch(r"[0-9a-fA-FxX\s()<>|&+*\-~]*", body) or not body.strip():
            raise SystemExit(f"check_header: cannot read the value of {name}: {raw[name]}")
        values[name] = eval(body, {"__builtins__": {}}, {})
        return values[name]

    for name in raw:
        if name.endswith("_H"):
            continue
        evaluate(name)
    return values


def field_list(content):
    """Fields written as [hi:lo] name or [bit] name, in the order given."""
    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s+([^,;:.\[]+)", content):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        name = match.group(3).split("(")[0].strip()
        name = re.sub(r"\s+", "_", name).upper()
        fields.append((name, high, low, match.end()))
    return fields


def register_names(cell):
    return re.findall(r"``(\w+)``", cell)


def main():
    for path in (HEADER, PACKAGE, SPEC):
        if not os.path.exists(path):
            print(f"check_header: missing {path}")
            return 1
    check = Checker()
    header = parse_header(HEADER)
    package = parse_package(PACKAGE)
    spec = open(SPEC).read()
    tables = parse_list_tables(spec)
    print(f"check_header: {len(header)} header values, {len(package)} package values")

    # Register offsets and reset values
    print("check_header: register map")
    registers = find_table(tables, ["Offset", "Name", "Access", "Reset", "Content"])
    documented = set()
    contents = {}
    for offset_cell, name_cell, access, reset_cell, content in registers:
        names = register_names(name_cell)
        offsets = [parse_int(value) for value in re.findall(r"0x[0-9a-fA-F]+", offset_cell)]
        reset = parse_int(reset_cell)
        if len(names) == 2 and len(offsets) == 2:
            first, last = names
            base = re.match(r"([A-Z_]+?)(\d+)$", first)
            count = int(re.match(r"[A-Z_]+?(\d+)$", last).group(1)) - int(base.group(2)) + 1
            stem = base.group(1)
            documented.add(first)
            check.equal(f"IGP_REG_{first}", header.get(f"IGP_REG_{first}"), offsets[0])
            check.equal(f"REG_{first}", package.get(f"REG_{first}"), offsets[0])
            check.equal(f"IGP_{stem}_COUNT", header.get(f"IGP_{stem}_COUNT"), count)
            check.equal(f"last {stem} offset", header[f"IGP_REG_{first}"] + 4 * (count - 1), offsets[1])
            check.equal(f"IGP_{stem}_RESET", header.get(f"IGP_{stem}_RESET"), reset)
            continue
        name = names[0]
        documented.add(name)
        contents[name] = content
        check.equal(f"IGP_REG_{name}", header.get(f"IGP_REG_{name}"), offsets[0])
        check.equal(f"REG_{name}", package.get(f"REG_{name}"), offsets[0])
        check.equal(f"IGP_{name}_RESET", header.get(f"IGP_{name}_RESET"), reset)

    for name, value in header.items():
        match = re.fullmatch(r"IGP_REG_(\w+)", name)
        if match:
            check.equal(f"{name} documented", match.group(1) in documented, True)
    for name in package:
        match = re.fullmatch(r"REG_(\w+)", name)
        if match:
            check.equal(f"{name} documented", match.group(1) in documented, True)
    offsets = [header[f"IGP_REG_{name}"] for name in documented if f"IGP_REG_{name}" in header]
    check.equal("offsets unique", len(offsets), len(set(offsets)))

    # Reset values held in the package
    print("check_header: package reset values")
    check.equal("ID_VALUE", package.get("ID_VALUE"), header["IGP_ID_RESET"])
    for name in ("BUS_RETRY", "PWR_TIMEOUT", "PWR_SETTLE", "PWR_OFF", "HEALTH_STUCK"):
        check.equal(f"{name}_RESET", package.get(f"{name}_RESET"), header[f"IGP_{name}_RESET"])
    health = (package["HEALTH_HW_MAX_RESET"] << 16) | package["HEALTH_HW_MIN_RESET"]
    check.equal("HEALTH_HW_MIN_RESET and HEALTH_HW_MAX_RESET", health, header["IGP_HEALTH_HW_RESET"])
    age = (package["AGE_DWELL_RESET"] << 16) | package["AGE_ENABLE_RESET"]
    check.equal("AGE_ENABLE_RESET and AGE_DWELL_RESET", age, header["IGP_AGE_CTRL_RESET"])
    limits = [int(value) for value in re.findall(r"\((\d+)\)", contents["HEALTH_HW"])]
    check.equal("HEALTH_HW limits in the content column", limits,
                [package["HEALTH_HW_MIN_RESET"], package["HEALTH_HW_MAX_RESET"]])

    # Ring-oscillator registers: reset values from the package fields, the values in the
    # content column, the field widths and the gate range
    print("check_header: ring-oscillator registers")
    ro_fields = {register: {name: (high, low) for name, high, low, _ in field_list(contents[register])}
                 for register in ("RO_CTRL", "RO_THRESH_LO", "RO_THRESH_HI")}

    def place(register, field, value):
        return value << ro_fields[register][field][1]

    check.equal("RO_CTRL reset from the package",
                place("RO_CTRL", "SOURCE", package["RO_SOURCE_RESET"]) |
                place("RO_CTRL", "GATE", package["RO_GATE_RESET"]) |
                place("RO_CTRL", "CLASS0_MAX", package["RO_CLASS0_MAX_RESET"]),
                header["IGP_RO_CTRL_RESET"])
    check.equal("RO_THRESH_LO reset from the package",
                place("RO_THRESH_LO", "T1", package["RO_T1_RESET"]) |
                place("RO_THRESH_LO", "T2", package["RO_T2_RESET"]), header["IGP_RO_THRESH_LO_RESET"])
    check.equal("RO_THRESH_HI reset from the package", place("RO_THRESH_HI", "T3", package["RO_T3_RESET"]),
                header["IGP_RO_THRESH_HI_RESET"])
    for name in ("MIN", "MAX"):
        check.equal(f"RO_WINDOW_{name}_RESET", package.get(f"RO_WINDOW_{name}_RESET"),
                    header[f"IGP_RO_WINDOW_{name}_RESET"])
        scale = re.findall(r"\(([\d.]+)\)", contents[f"RO_WINDOW_{name}"])
        check.equal(f"RO_WINDOW_{name} value in the content column", len(scale), 1)
        if scale:
            check.equal(f"RO_WINDOW_{name} reset as a count per gate cycle",
                        round(float(scale[0]) * (1 << RO_FRACTION_BITS)), header[f"IGP_RO_WINDOW_{name}_RESET"])
    check.equal("RO_CTRL class0_max in the content column",
                [int(value) for value in re.findall(r"\((\d+)\)", contents["RO_CTRL"])],
                [package["RO_CLASS0_MAX_RESET"]])
    check.equal("RO_THRESH_LO thresholds in the content column",
                [int(value) for value in re.findall(r"\((\d+)\)", contents["RO_THRESH_LO"])],
                [package["RO_T1_RESET"], package["RO_T2_RESET"]])
    check.equal("RO_THRESH_HI threshold in the content column",
                [int(value) for value in re.findall(r"\((\d+)\)", contents["RO_THRESH_HI"])],
                [package["RO_T3_RESET"]])
    for register, field, width in RO_FIELD_WIDTHS:
        high, low = ro_fields[register][field]
        check.equal(f"{width} against {register}.{field}", package.get(width), high - low + 1)
    for name in ("MIN", "MAX"):
        high, low, _ = field_list(contents[f"RO_WINDOW_{name}"])[0][1:]
        check.equal(f"RO_WINDOW_W against RO_WINDOW_{name}", package.get("RO_WINDOW_W"), high - low + 1)
    gate_range = re.search(r"\((\d+) to (\d+)\)", contents["RO_CTRL"])
    check.equal("gate range in the content column", gate_range is not None, True)
    refusal = re.search(r"``RO_CTRL`` that would set its gate field.*?outside (\d+) to (\d+)", spec, re.DOTALL)
    check.equal("gate refusal in the APB section", refusal is not None, True)
    for found in (gate_range, refusal):
        if found:
            bounds = [int(found.group(1)), int(found.group(2))]
            check.equal("RO_GATE_MIN and RO_GATE_MAX", [package.get("RO_GATE_MIN"), package.get("RO_GATE_MAX")],
                        bounds)
            check.equal("IGP_RO_GATE_MIN and IGP_RO_GATE_MAX",
                        [header.get("IGP_RO_GATE_MIN"), header.get("IGP_RO_GATE_MAX")], bounds)
    check.equal("RO_GATE_RESET inside the gate range",
                package["RO_GATE_MIN"] <= package["RO_GATE_RESET"] <= package["RO_GATE_MAX"], True)
    sources = re.search(r"source, (\d+) PUF SRAM, (\d+) RO array", contents["RO_CTRL"])
    check.equal("source values in the content column", sources is not None, True)
    if sources:
        check.equal("IGP_RO_SOURCE_SRAM", header.get("IGP_RO_SOURCE_SRAM"), int(sources.group(1)))
        check.equal("IGP_RO_SOURCE_RO", header.get("IGP_RO_SOURCE_RO"), int(sources.group(2)))

    # Record header words of the two sources
    print("check_header: record header words")
    words = re.search(r"header word is therefore (0x[0-9a-fA-F]+) for a record of the PUF SRAM and\s+"
                      r"(0x[0-9a-fA-F]+) for a record of the RO array", spec)
    check.equal("record header sentence found", words is not None, True)
    if words:
        for index, source in enumerate(("SRAM", "RO")):
            built = ((package["REC_WORDS"] << 16) | (package[f"REC_SOURCE_{source}"] << 12) |
                     (package["REC_CODE"] << 8) | package["REC_VERSION"])
            check.equal(f"record header of the {source} source", built, parse_int(words.group(index + 1)))

    # Field positions
    print("check_header: register fields")
    for register in FIELD_REGISTERS:
        fields = field_list(contents[register])
        check.equal(f"{register} has fields", bool(fields), True)
        for name, high, low, _ in fields:
            mask = ((1 << (high - low + 1)) - 1) << low
            check.equal(f"IGP_{register}_{name}_SHIFT", header.get(f"IGP_{register}_{name}_SHIFT"), low)
            check.equal(f"IGP_{register}_{name}_MASK", header.get(f"IGP_{register}_{name}_MASK"), mask)

    for register in SINGLE_FIELD_REGISTERS:
        fields = field_list(contents[register])
        check.equal(f"{register} has one field", len(fields), 1)
        if fields:
            _, high, low, _ = fields[0]
            check.equal(f"IGP_{register}_MASK", header.get(f"IGP_{register}_MASK"),
                        ((1 << (high - low + 1)) - 1) << low)

    # Interrupt bits
    print("check_header: interrupt bits")
    for name, high, low, _ in field_list(contents["INTR_STATE"]):
        check.equal(f"INTR_{name}", package.get(f"INTR_{name}"), low)

    # Alert causes, listed after each group name in bit order
    print("check_header: alert causes")
    cause_text = contents["ALERT_CAUSE"]
    for group, high, low, end in field_list(cause_text):
        names = cause_text[end:].lstrip(": ").split(";")[0].split("[")[0]
        names = [word.strip().upper() for word in names.split(",") if word.strip()]
        check.equal(f"{group} cause count", len(names), high - low + 1)
        for index, cause in enumerate(names):
            check.equal(f"IGP_ALERT_{group}_{cause}", header.get(f"IGP_ALERT_{group}_{cause}"),
                        1 << (low + index))
            check.equal(f"{group}_{cause}", package.get(f"{group}_{cause}"), index)

    # Opcodes
    print("check_header: opcodes")
    opcodes = find_table(tables, ["Opcode", "Name", "Action"])
    for code, name, _ in opcodes:
        check.equal(f"IGP_OP_{name}", header.get(f"IGP_OP_{name}"), parse_int(code))
        check.equal(f"OP_{name}", package.get(f"OP_{name}"), parse_int(code))
    documented_ops = {name for _, name, _ in opcodes}
    for name in package:
        if name.startswith("OP_") and name != "OP_NONE":
            check.equal(f"{name} documented", name[3:] in documented_ops, True)

    # Status codes
    print("check_header: status codes")
    statuses = find_table(tables, ["Status", "Name", "Meaning"])
    documented_status = set()
    for code, name_cell, _ in statuses:
        name = register_names(name_cell)[0]
        documented_status.add(name)
        check.equal(f"IGP_ST_{name}", header.get(f"IGP_ST_{name}"), parse_int(code))
        check.equal(f"ST_{name}", package.get(f"ST_{name}"), parse_int(code))
    for name in list(package) + list(header):
        match = re.fullmatch(r"(?:IGP_)?ST_(\w+)", name)
        if match:
            check.equal(f"{name} documented", match.group(1) in documented_status, True)

    # Policy field and the root parent
    print("check_header: policy and parent")
    policy = re.search(r"``policy`` field holds (.*?)\.\s", spec, re.DOTALL)
    check.equal("policy sentence found", policy is not None, True)
    if policy:
        fields = field_list(policy.group(1).replace(" and ", ", "))
        names = {name: (high, low) for name, high, low, _ in fields}
        check.equal("IGP_POLICY_PORT_MASK", header.get("IGP_POLICY_PORT_MASK"),
                    ((1 << (names["CONSUMER_PORT"][0] - names["CONSUMER_PORT"][1] + 1)) - 1)
                    << names["CONSUMER_PORT"][1])
        check.equal("IGP_POLICY_EXPORTABLE", header.get("IGP_POLICY_EXPORTABLE"),
                    1 << names["EXPORTABLE"][1])
        check.equal("IGP_POLICY_LOCK", header.get("IGP_POLICY_LOCK"), 1 << names["LOCK"][1])
    root = re.search(r"or (\d+) \(the root\)", spec)
    check.equal("root parent found", root is not None, True)
    if root:
        check.equal("IGP_PARENT_ROOT", header.get("IGP_PARENT_ROOT"), int(root.group(1)))
        check.equal("PARENT_ROOT", package.get("PARENT_ROOT"), int(root.group(1)))

    print(f"check_header: {check.passed} passed, {check.failed} failed")
    return 0 if check.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
