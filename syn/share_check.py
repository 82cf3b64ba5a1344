#!/usr/bin/env python3
# Gated share net check

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from pyosys import libyosys as ys

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "formal"))
from run import stage_sources  # noqa: E402

MARK = ys.IdString("\\igp_share_gate")
SAT = "sat -timeout 300 -verify"
YOSYS_TIMEOUT = 1800
SCRIPT = Path(__file__).resolve()


def say(text):
    print(f"share-check: {text}", flush=True)


def fail(text):
    say(f"FAIL ({text})")
    sys.exit(1)


def run(design, *commands):
    ys.run_pass("; ".join(commands), design)


def name(item):
    return item.name.str()[1:]


def wire(module, net):
    return module.wire(ys.IdString("\\" + net))


def ports(module, direction):
    return {name(w): w.width for w in module.wires_.values() if getattr(w, direction) and w.name.str()[0] == "\\"}


# Return one bit of a port, adding the port with the given width if it is new
def port_bit(module, net, width, is_input, bit):
    found = wire(module, net)
    if not found:
        found = module.addWire(ys.IdString("\\" + net), width)
        found.port_input, found.port_output = is_input, not is_input
    return ys.SigSpec(found, bit, 1)


# Group the marked nets by module and gate into pairs of equal width
def read_pairs(module):
    marks = {name(w): (w.width, w.get_string_attribute(MARK)) for w in module.wires_.values() if w.has_attribute(MARK)}
    pairs = {}
    for net, (width, gate) in sorted(marks.items()):
        pairs.setdefault((net.rpartition(".")[0], gate), []).append(net)
    for (scope, gate), nets in pairs.items():
        if len(nets) != 2 or marks[nets[0]][0] != marks[nets[1]][0]:
            fail(f"gate {gate} in {scope} does not gate one pair of equal nets")
    if not pairs:
        fail("no net carries the share gate attribute")
    return {net: width for net, (width, _) in sorted(marks.items())}, pairs


# Keep the cones of the marked nets, their gates and the registers that read them, with
# every register and marked net cut into an input and an output
def prepare_rtl(args, work):
    stage_sources(work / "rtl")
    os.chdir(work / "rtl")
    design = ys.Design()
    run(design, *[f"read_liberty -lib {lib}" for lib in args.lib],
        f"read_slang -DSYNTHESIS -f {args.flist} --top igp_top", "proc", "flatten -noscopeinfo")
    top = design.top_module()
    marks, pairs = read_pairs(top)
    for (scope, gate), nets in pairs.items():
        say(f"{' and '.join(nets)}: {marks[nets[0]]} bits each, gated by {gate}")
    if args.marks:
        Path(args.marks).write_text("".join(f"{net} {width}\n" for net, width in marks.items()))
        return say(f"wrote {args.marks}")

    # Cut the marked nets and find the registers that read them
    marked = " ".join(f"w:{net}" for net in marks)
    run(design, f"expose -cut {marked}", "expose -evert-dff t:$dff", "delete t:$dff",
        f"select -set cut {' '.join(f'w:{net}.i' for net in marks)}", "select @cut %co* o:*.d %i")
    registers = sorted(name(w)[:-2] for w in top.selected_wires())
    say(f"registers the marked nets reach: {', '.join(registers)}")
    outputs = marked + "".join(f" w:{register}.d" for register in registers)
    gates = " ".join(f"w:{scope}.{gate}" for scope, gate in pairs)
    run(design, "select -clear", f"select -set outputs {outputs}", f"select -set keep @outputs {gates}",
        "delete c:* @keep %ci* %d", "delete -output o:* @outputs %d", "opt_clean", "rename igp_top share_rtl",
        "select share_rtl", f"write_rtlil -selected {work}/rtl.il")


# Join one netlist with the RTL, with shared inputs for paired registers and cut nets
def check_netlist(args):
    label, path = args.check
    if not Path(path).is_file():
        fail(f"{label}: no netlist {path}")
    design = ys.Design()
    run(design, *[f"read_liberty -lib {lib}" for lib in args.lib], f"read_verilog {path}",
        "hierarchy -check -top igp_top", f"read_rtlil {args.work}/rtl.il")
    top, rtl = design.module(ys.IdString("\\igp_top")), design.module(ys.IdString("\\share_rtl"))
    registers = {net[:-2]: width for net, width in ports(rtl, "port_input").items() if net.endswith(".q")}
    outputs = ports(rtl, "port_output")
    marks, pairs = read_pairs(rtl)

    # Find every bit of each marked net by its name
    for net, width in marks.items():
        missing = [f"{net}[{bit}]" for bit in range(width) if not wire(top, f"{net}[{bit}]")]
        say(f"{label}: {net}: {width - len(missing)} of {width} nets present")
        if missing:
            fail(f"{label}: no net {', '.join(missing[:4])}" + (" and more" if len(missing) > 4 else ""))

    # Pair each flip-flop with the RTL register bit that its instance name begins with
    flops = [cell for cell in top.cells_.values()
             if re.search(r"\$_\w*DFF", name(cell)) and cell.hasPort(ys.IdString("\\Q"))]
    paired = {}
    for cell in flops:
        base = name(cell).split("$")[0]
        match = re.fullmatch(r"(.+)\[(\d+)\]", base)
        register, bit = (base, 0) if registers.get(base) == 1 else match.group(1, 2) if match else (base, 1)
        if int(bit) < registers.get(register, 0):
            paired[(register, int(bit))] = cell
    say(f"{label}: {len(flops):,} flip-flops, {len(paired):,} paired with RTL register bits")
    lost = [f"{net[:-2]}[{bit}]" for net, width in outputs.items() if net.endswith(".d")
            for bit in range(width) if (net[:-2], bit) not in paired]
    if lost:
        fail(f"{label}: no flip-flop for {lost[0]} and {len(lost) - 1} more bits")

    # Replace each paired flip-flop by its RTL register's input and, where reached, output
    for (register, bit), cell in paired.items():
        width = registers[register]
        top.connect(cell.getPort(ys.IdString("\\Q")), port_bit(top, f"{register}.q", width, True, bit))
        if f"{register}.d" in outputs:
            top.connect(port_bit(top, f"{register}.d", width, False, bit), cell.getPort(ys.IdString("\\D")))
        top.remove(cell)

    # Cut each marked net and gather its bits into nets of the RTL's width
    bits = " ".join(f"igp_top/w:{net}[[]*" for net in marks)
    run(design, f"expose -cut {bits}", f"delete -port {bits}")
    for net, width in marks.items():
        for bit in range(width):
            top.connect(port_bit(top, net, width, False, bit), ys.SigSpec(wire(top, f"{net}[{bit}]")))
            top.connect(ys.SigSpec(wire(top, f"{net}[{bit}].i")), port_bit(top, f"{net}.i", width, True, bit))
    top.fixup_ports()

    # Keep the cones of the RTL's outputs with their cell functions, and free every loose net
    run(design, f"select -set outputs {' '.join(f'igp_top/w:{net}' for net in outputs)}",
        "delete -output igp_top/o:* @outputs %d", "delete igp_top/c:* @outputs %ci* %d",
        f"read_liberty -overwrite -ignore_miss_func {args.lib[-1]}", "flatten -noscopeinfo igp_top",
        "delete igp_top/c:* igp_top/t:$* %d igp_top/t:$_*DFF* igp_top/t:$_*LATCH* igp_top/t:$_SR_* %u",
        "delete share_rtl/c:* share_rtl/t:$* %d", "setundef -undriven -expose igp_top share_rtl",
        "opt_clean igp_top share_rtl")
    for one, other in ((top, rtl), (rtl, top)):
        for net, width in ports(one, "port_input").items():
            port_bit(other, net, width, True, 0)
        other.fixup_ports()
    say(f"{label}: {len(ports(top, 'port_input')):,} inputs and {len(outputs)} outputs joined with the RTL")

    # Prove the marked nets and reached registers equal to the RTL, then the gate of each pair
    run(design, "equiv_make share_rtl igp_top share_equiv", "hierarchy -top share_equiv", "equiv_simple",
        "equiv_status -assert")
    say(f"{label}: the marked nets and the data inputs of the reached registers equal the RTL: holds")
    for (scope, gate), nets in pairs.items():
        enable, one, other, width = f"{scope}.{gate}_gold", f"{nets[0]}_gate", f"{nets[1]}_gate", marks[nets[0]]
        zeros, ones = f"{width}'b0", f"{width}'b{'1' * width}"
        for words, command in ((f"the nets of {scope} are 0 while {gate} is 0",
                                f"-set {enable} 0 -prove {one} {zeros} -prove {other} {zeros}"),
                               (f"every net of {scope} can be 1 with {gate} on",
                                f"-set {enable} 1 -set {one} {ones} -set {other} {ones}"),
                               (f"{gate} can be 0", f"-set {enable} 0")):
            run(design, f"select -set roots w:{one} w:{other} w:{enable}", f"{SAT} {command} @roots %ci*")
            say(f"{label}: {words}: holds")


# Check each netlist in a Yosys process of its own, and name the nets of a failed proof
def check(args, job):
    start, (label, _, path) = time.time(), job.partition("=")
    log = Path(args.work) / f"{label}.log"
    command = ["yosys", "-q", "-l", str(log), "-y", str(SCRIPT), "--", "--check", label, path,
               "--work", args.work, *(f"--lib={lib}" for lib in args.lib)]
    try:
        code = subprocess.run(command, timeout=YOSYS_TIMEOUT).returncode
    except subprocess.TimeoutExpired:
        code = say(f"{label}: no verdict within {YOSYS_TIMEOUT} s") or "timeout"
    for line in [line for line in log.read_text().splitlines() if "Unproven $equiv" in line][:4]:
        say(f"{label}: {line.strip()}")
    say(f"{label}: {'PASS' if code == 0 else 'FAIL'} ({time.time() - start:.0f} s)")
    return code == 0


def main():
    # Resolve every path before the RTL step moves into its staged copy
    start, absolute = time.time(), lambda path: str(Path(path).resolve())
    parser = argparse.ArgumentParser(description="Gated share nets in the netlists")
    parser.add_argument("--flist", default="rtl/igp_sg13g2.f")
    parser.add_argument("--lib", action="append", type=absolute, required=True, help="Liberty file, the cells last")
    parser.add_argument("--netlist", action="append", default=[], help="LABEL=PATH")
    parser.add_argument("--marks", type=absolute, help="only write the marked nets and their widths to this file")
    parser.add_argument("--work", type=absolute, required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--check", nargs=2, help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.check:
        return check_netlist(args)
    args.netlist = [f"{label}={absolute(path)}" for label, _, path in (job.partition("=") for job in args.netlist)]
    Path(args.work).mkdir(parents=True, exist_ok=True)
    prepare_rtl(args, Path(args.work))
    if args.marks:
        return
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        verdicts = list(pool.map(lambda job: check(args, job), args.netlist))
    passed = bool(verdicts) and all(verdicts)
    say(f"{'PASS' if passed else 'FAIL'} ({sum(verdicts)} of {len(verdicts)} netlists, {time.time() - start:.0f} s)")
    sys.exit(0 if passed else 1)


main()
