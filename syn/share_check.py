#!/usr/bin/env python3
# Gated share net check

import argparse
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "formal"))
from run import stage_sources  # noqa: E402

MARK = "igp_share_gate"
SAT = "sat -timeout 300"
YOSYS_TIMEOUT = 1800


class CheckError(Exception):
    pass


def say(text):
    print(f"share-check: {text}", flush=True)


def yosys(work, name, commands, cwd=None):
    (work / f"{name}.ys").write_text("\n".join(commands) + "\n")
    try:
        run = subprocess.run(["yosys", "-q", "-l", f"{work}/{name}.log", "-s", f"{work}/{name}.ys"],
                             cwd=cwd, capture_output=True, text=True, timeout=YOSYS_TIMEOUT)
    except subprocess.TimeoutExpired:
        raise CheckError(f"yosys did not finish {name} within {YOSYS_TIMEOUT} s")
    if run.returncode != 0:
        raise CheckError(f"yosys stopped in {name}: {(run.stderr or 'no message').strip().splitlines()[-1]}")
    return (work / f"{name}.log").read_text()


# Read the wires of a dump with their widths, directions and attributes
def dump_wires(path):
    wires, attributes = [], {}
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("connect "):
            continue
        match = re.fullmatch(r'attribute \\(\S+) "?(.*?)"?', line)
        if match:
            attributes[match.group(1)] = match.group(2)
            continue
        match = re.fullmatch(r"wire (?:width (\d+) )?(?:(input|output|inout) \d+ )?\\(\S+)", line)
        if not match:
            raise CheckError(f"unparsed line '{line}' in {path}")
        wires.append((match.group(3), int(match.group(1) or 1), match.group(2), attributes))
        attributes = {}
    return wires


def bits(net, width):
    return [f"{net}[{i}]" for i in range(width)]


# Read the marked nets of the RTL and the registers that they reach, bit by bit, and
# keep the RTL with every register and marked net cut open
def read_rtl(flist, libs, work):
    stage_sources(work / "rtl")
    yosys(work, "rtl", [
        *[f"read_liberty -lib {lib}" for lib in libs],
        f"read_slang -DSYNTHESIS -f {flist} --top igp_top", "proc", "flatten -noscopeinfo",
        f"tee -q -o {work}/marks.txt dump w:* a:{MARK} %i", "design -save rtl", "techmap",
        f"tee -q -o {work}/reached.txt dump w:* a:{MARK} %i %co*:-$_DFF_P_[Q] t:$_DFF_P_ %i %co1:+[Q] w:* %i",
        "design -load rtl", "expose -evert-dff t:$dff", f"expose -cut w:* a:{MARK} %i", "delete t:* t:$* %d",
        f"select -set seed w:* a:{MARK} %i x:*.i %co* x:*.d %i", "select -set keep @seed %ci*", "delete c:* @keep %d",
        f"tee -q -o {work}/registers.txt dump w:*.q", "rename igp_top share_rtl", "select share_rtl",
        f"write_rtlil -selected {work}/rtl.il",
    ], cwd=work / "rtl")
    pairs = {}
    for name, width, _, attributes in dump_wires(work / "marks.txt"):
        pairs.setdefault((name.rpartition(".")[0], attributes[MARK]), []).append((name, width))
    for (scope, gate), nets in pairs.items():
        if len(nets) != 2 or nets[0][1] != nets[1][1]:
            raise CheckError(f"gate {gate} in {scope} does not gate one pair of equal nets")
    registers = {name[:-2]: width for name, width, *_ in dump_wires(work / "registers.txt")}
    return registers, sorted(pairs.items()), [(name, width) for name, width, *_ in dump_wires(work / "reached.txt")]


# Join the RTL and the netlist: shared inputs, paired registers, and each marked net
# passed on to its loads or, in the cut design, its loads on a free value in both
def wrapper(name, cut, inputs, ties, pairs):
    lines, rtl, net = [f"module {name};"], [], []
    for port, width in inputs:
        lines.append(f"  wire [{width - 1}:0] \\{port} ;")
        rtl.append(f".\\{port} (\\{port} )")
        net.append(f".\\{port} (\\{port} )")
    for index, (register, width, flops) in enumerate(ties):
        lines.append(f"  wire [{width - 1}:0] tie{index};")
        rtl.append(f".\\{register}.q (tie{index})")
        net += [f".\\{q} (tie{index}[{bit}])" for bit, q in flops]
    for index, (_, nets) in enumerate(pairs):
        for side, (share, width) in zip("ab", nets):
            names = [f"{kind}{index}_{side}" for kind in ("pair", "rtl", "free")]
            lines += [f"  wire [{width - 1}:0] {wire};" for wire in names]
            rtl += [f".\\{share} ({names[1]})", f".\\{share}.i ({names[2] if cut else names[1]})"]
            for i, bit in enumerate(bits(share, width)):
                net += [f".\\{bit} ({names[0]}[{i}])", f".\\{bit}.i ({names[2] if cut else names[0]}[{i}])"]
    return "\n".join(lines + ["  share_rtl u_rtl (" + ", ".join(rtl) + ");",
                              "  share_net u_net (" + ", ".join(net) + ");", "endmodule", ""])


def check_netlist(job):
    label, path, libs, (registers, pairs, reached), work = job
    start = time.time()
    work.mkdir(parents=True)
    try:
        if not Path(path).is_file():
            raise CheckError(f"no netlist {path}")
        say(f"{label}: reading {path}")
        marked = " ".join(f"igp_top/w:{bit}" for _, nets in pairs for net, width in nets for bit in bits(net, width))
        yosys(work, "netlist", [
            *[f"read_liberty -lib {lib}" for lib in libs], f"read_liberty -overwrite -ignore_miss_func {libs[-1]}",
            f"read_verilog {path}", "hierarchy -check -top igp_top",
            "select -set flops igp_top/n:*$_*DFF* %co1:+[Q] w:* %i %ci1:+[Q] igp_top/n:*$_*DFF* %i",
            f"tee -q -o {work}/flops.txt dump @flops", f"tee -q -o {work}/ports.txt dump igp_top/x:*",
            f"tee -q -o {work}/nets.txt select -list {marked}",
            "select -set q @flops %co1:+[Q] igp_top/w:* %i igp_top/x:* %d",
            "expose -input @q", f"expose -cut {marked}",
            "select -set seed " + marked + "".join(f" igp_top/n:{name}[[]*$_*DFF* igp_top/n:{name}$_*DFF*"
                                                   for name, _ in reached),
            "select -set keep @seed %ci*", "delete igp_top/c:* @keep %d", "delete @flops",
            "rename igp_top share_net", f"write_rtlil {work}/netlist.il"])

        # Find every marked net by its name
        present = {line.split("/", 1)[1] for line in (work / "nets.txt").read_text().split()}
        for _, nets in pairs:
            for net, width in nets:
                missing = [bit for bit in bits(net, width) if bit not in present]
                say(f"{label}: {net}: {width - len(missing)} of {width} nets present")
                if missing:
                    raise CheckError(f"no net {', '.join(missing[:4])}" + (" and more" if len(missing) > 4 else ""))

        # Pair each flip-flop with its RTL register bit by instance name
        text = (work / "flops.txt").read_text()
        cells = re.findall(r"^\s*cell \\\S+ \\(\S+)\n(.*?)^\s*end$", text, re.M | re.S)
        if len(cells) != text.count("\n  cell "):
            raise CheckError("unparsed flip-flop dump")
        flops = {}
        for cell, body in cells:
            pins = {pin: net.replace(" ", "") for pin, net in re.findall(r"connect \\(\w+) \\(\S+(?: \[\d+\])?)", body)}
            if not {"D", "Q"} <= set(pins):
                raise CheckError(f"flip-flop {cell} has no D or Q")
            base = cell.split("$")[0]
            match = re.fullmatch(r"(.+)\[(\d+)\]", base)
            if registers.get(base) == 1:
                flops[(base, 0)] = pins
            elif match and int(match.group(2)) < registers.get(match.group(1), 0):
                flops[(match.group(1), int(match.group(2)))] = pins
        ports = dump_wires(work / "ports.txt")
        ties = {}
        for (register, bit), pins in flops.items():
            if pins["Q"] not in {name for name, *_ in ports}:
                ties.setdefault(register, []).append((bit, pins["Q"]))
        say(f"{label}: {len(cells):,} flip-flops, {sum(map(len, ties.values())):,} paired with RTL register bits")
        inputs = [(name, width) for name, width, direction, _ in ports if direction == "input"]
        ties = [(register, registers[register], bits_) for register, bits_ in sorted(ties.items())]
        (work / "top.v").write_text(wrapper("share_top", False, inputs, ties, pairs)
                                    + wrapper("share_cut", True, inputs, ties, pairs))

        # Properties of each pair, then of each reached register with the marked nets cut
        steps, cut_steps = [], []
        for index, ((scope, gate), nets) in enumerate(pairs):
            width = nets[0][1]
            gated, ones, both = f"u_rtl.{scope}.{gate}", f"{width}'b" + "1" * width, f"pair{index}_a,pair{index}_b"
            cone = f"w:pair{index}_* w:rtl{index}_* %u w:{gated} %u %ci*"
            steps += [
                (index, f"the nets of {scope} equal their RTL nets",
                 f"-prove {both} rtl{index}_a,rtl{index}_b -show pair{index}_a,pair{index}_b,rtl{index}_a,rtl{index}_b {cone}"),
                (index, f"the nets of {scope} are 0 while {gate} is 0", f"-set {gated} 1'b0 -prove {both} "
                 f"{2 * width}'b" + "0" * 2 * width + f" -show pair{index}_a,pair{index}_b {cone}"),
                (index, f"every net of {scope} can be 1 with {gate} on",
                 f"-set {gated} 1'b1 -set pair{index}_a {ones} -set pair{index}_b {ones} {cone}"),
                (index, f"{gate} can be 0", f"-set {gated} 1'b0 {cone}")]
        for register, width in reached:
            lost = [bit for bit in range(width) if (register, bit) not in flops]
            if lost:
                raise CheckError(f"no flip-flop for {register}[{lost[0]}] and {len(lost) - 1} more bits")
            data = [flops[(register, bit)]["D"] for bit in reversed(range(width))]
            cone = " ".join(f"w:u_net.{net}" for net in data) + " %u" * (width - 1)
            cut_steps.append((None, f"with the marked nets cut, {register} takes its RTL value",
                              f"-prove {','.join('u_net.' + net for net in data)} u_rtl.{register}.d "
                              f"{cone} w:u_rtl.{register}.d %u %ci*"))
        script = [f"read_rtlil {work}/netlist.il", f"read_rtlil {work.parent}/rtl.il",
                  f"read_verilog {work}/top.v", "design -save base"]
        for top, group in (("share_top", steps), ("share_cut", cut_steps)):
            script += ["design -load base", f"hierarchy -top {top}", "flatten -noscopeinfo",
                       "delete t:$_*DFF* t:$_*LATCH* t:$_SR_*", "delete t:* t:$* %d"]
            script += [line for number, (*_, command) in enumerate(group, len(script))
                       for line in (f"log SHARE-STEP {top} {number}", f"{SAT} {command}")]
        say(f"{label}: proving {len(steps) + len(cut_steps)} properties")
        log = yosys(work, "proofs", script)

        # Judge each step by the solver's own verdict line
        parts = re.split(r"^SHARE-STEP (\S+ \d+)$", log, flags=re.M)
        found = dict(zip(parts[1::2], parts[2::2]))
        passed = True
        steps_run = [line[15:] for line in script if line.startswith("log SHARE-STEP ")]
        for key, (index, words, command) in zip(steps_run, steps + cut_steps):
            verdict = re.search(r"SAT (?:proof|solving) finished - (no model found|model found)", found.get(key, ""))
            if not verdict:
                result = "undecided"
            elif (verdict.group(1) == "no model found") == ("-prove" in command):
                result = "holds"
            else:
                result = "fails" + (nets_shown(found[key], index, pairs) if index is not None else "")
            passed &= result == "holds"
            say(f"{label}: {words}: {result}")
    except CheckError as error:
        say(f"{label}: FAIL ({error})")
        return False
    say(f"{label}: {'PASS' if passed else 'FAIL'} ({time.time() - start:.0f} s)")
    return passed


# Name the nets that differ from the RTL, or are 1, in the model of a failed proof
def nets_shown(text, index, pairs):
    rows = dict(re.findall(r"^\s*\\(\S+)\s+\S+\s+\S+\s+([01x]+)$", text, re.M))
    hits = []
    for side, (net, width) in zip("ab", pairs[index][1]):
        value = rows.get(f"pair{index}_{side}", "")[::-1]
        other = rows.get(f"rtl{index}_{side}", "0" * width)[::-1]
        hits += [bit for bit, x, y in zip(bits(net, width), value, other) if x != y]
    return f" at {', '.join(hits[:4])}" + (f" and {len(hits) - 4} more" if len(hits) > 4 else "")


def main():
    parser = argparse.ArgumentParser(description="Gated share nets in the netlists")
    parser.add_argument("--flist", required=True)
    parser.add_argument("--lib", action="append", required=True, help="Liberty file, the cells last")
    parser.add_argument("--netlist", action="append", default=[], help="LABEL=PATH")
    parser.add_argument("--marks", help="only write the marked nets and their widths to this file")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    start = time.time()
    work = Path(args.work).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    try:
        if not shutil.which("yosys"):
            raise CheckError("yosys not found")
        rtl = read_rtl(args.flist, args.lib, work)
    except CheckError as error:
        say(f"FAIL ({error})")
        return 1
    for (scope, gate), nets in rtl[1]:
        say(f"{' and '.join(net for net, _ in nets)}: {nets[0][1]} bits each, gated by {gate}")
    if args.marks:
        Path(args.marks).write_text("".join(f"{net} {width}\n" for _, nets in rtl[1] for net, width in nets))
        say(f"wrote {args.marks}")
        return 0 if rtl[1] else 1
    say(f"registers the marked nets reach: {', '.join(name for name, _ in rtl[2])}")
    jobs = [(label, path, args.lib, rtl, work / label) for label, _, path in (n.partition("=") for n in args.netlist)]
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        verdicts = list(pool.map(check_netlist, jobs))
    passed = all(verdicts) and bool(rtl[1]) and bool(verdicts)
    say(f"{'PASS' if passed else 'FAIL'} ({sum(verdicts)} of {len(verdicts)} netlists, "
        f"{sum(2 * nets[0][1] for _, nets in rtl[1])} marked nets, {time.time() - start:.0f} s)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
