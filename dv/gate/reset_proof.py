#!/usr/bin/env python3
"""Prove on the netlist that every register mapped with a reset takes its
reset value while the reset is held.

Yosys names each flop after the register cell it was mapped from, so a flop
whose name ends in $_SDFF_PN0_, $_SDFFE_PP1P_ or $_SDFFCE_... came from a
register with a synchronous reset of that polarity and value. A four-state
simulator can keep such a flop at X through the reset when the mapped logic
computes its reset value as a ^ a or a & ~a. This script asks Yosys's SAT
solver instead. For each module of the hierarchical netlist it reads the
ASAP7 Liberty functions of the combinational cells, leaves every flop, macro
and submodule output free, holds the module's reset inputs (rst_n, presetn)
low and proves that the D input of each such flop equals its reset value.
A flop driven straight by a tie cell is compared with the tie.

A register whose RTL has no reset can still be mapped with one, when it is
assigned a constant under some condition. Those flops are listed in the
waiver file with the reason, one pattern a line, as
"<module instance path> <flop name>" in fnmatch form. A waiver that matches
nothing fails the check, as does a failed proof outside the waivers, a
module Yosys cannot read, or a netlist without a reset-mapped flop.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

FLOP_RE = re.compile(
    r"(DFFHQN?x\d+_ASAP7_75t_R)\s+\\(\S+?)\$_(SDFFC?E?)_P([NP])([01])[NP]?_\s*\(\s*"
    r"\.CLK\(\s*(\S+?)\s*\),\s*\.D\(\s*([^)]*?)\s*\),\s*\.(QN?)\(")
ANY_FLOP_RE = re.compile(r"^\s*(DFF\S*_ASAP7_75t_R)\s", re.M)
TIE_RE = re.compile(r"TIE(LO|HI)x\d+_ASAP7_75t_R\s+\S+\s*\(\s*\.(?:L|H)\(\s*([^)]*?)\s*\)")
MODULE_RE = re.compile(r"(?ms)^module (\\\S+|[A-Za-z_]\w*)\s*\(.*?^endmodule")
RESETS = ("rst_n", "presetn")


def escape(net):
    """Yosys command-line form of a net name."""
    return net if not net.startswith("\\") else "\\" + net[1:]


def module_path(name):
    # tdmc_x$tdmc_top.u_a.u_b -> u_a.u_b ; the top module keeps its own name
    return name.split("$tdmc_top.", 1)[1] if "$tdmc_top." in name else name


def yosys_head(libs, src, top):
    """Reads the cell functions and one module, flattened."""
    lines = ["read_liberty -ignore_miss_func %s" % lib for lib in libs["comb"]]
    lines += ["read_liberty -lib %s" % lib for lib in libs["seq"]]
    lines += ["read_verilog %s" % src, "hierarchy -top %s" % escape("\\" + top), "flatten"]
    return "\n".join(lines) + "\n"


def sat_line(sets, proves, selection=""):
    """One SAT call with the resets held low, proving every (net, value) pair."""
    return "sat -ignore_unknown_cells %s %s %s\n" % (
        " ".join("-set %s 0" % r for r in sets),
        " ".join("-prove %s %s" % (escape(d), v) for d, v in proves), selection)


def run_yosys(args, work, tag, script_text):
    script = os.path.join(work, tag + ".ys")
    log = os.path.join(work, tag + ".log")
    with open(script, "w") as f:
        f.write(script_text)
    if os.path.exists(log):
        os.remove(log)
    try:
        subprocess.run([args.yosys, "-q", "-l", log, script], capture_output=True,
                       timeout=args.timeout, check=False)
    except subprocess.TimeoutExpired:
        return None
    return open(log).read() if os.path.exists(log) else ""


def verdicts(text):
    """The SAT verdicts of a log, in order: proved, failed."""
    return re.findall(r"SAT proof finished - (?:no model found: (SUCCESS)|model found: (FAIL))", text)


def run_proof(args, libs, work, tag, src, top, sets, proves):
    """One proof of every pair at once: proved, failed, timeout or error."""
    text = run_yosys(args, work, tag, yosys_head(libs, src, top) + sat_line(sets, proves))
    if text is None:
        return "timeout"
    found = verdicts(text)
    if len(found) != 1:
        return "error"
    return "proved" if found[0][0] else "failed"


def run_each(args, libs, work, tag, src, top, sets, proves):
    """One proof a pair, each over the input cone of its net only. Returns a
    list of proved/failed, or None when the log does not give one verdict a
    pair."""
    script = yosys_head(libs, src, top)
    for d, v in proves:
        script += sat_line(sets, [(d, v)], "w:%s %%ci* %s" % (escape(d), " ".join("w:%s" % r for r in sets)))
    text = run_yosys(args, work, tag, script)
    if text is None:
        return None
    found = verdicts(text)
    if len(found) != len(proves):
        return None
    return ["proved" if ok else "failed" for ok, _ in found]


def prove_halves(args, libs, work, tag, src, top, sets, group):
    """Proves the (flop, net, value) triples at once, splitting a part that
    fails until each failing flop stands alone. Returns (failing flops,
    error)."""
    failing = []
    pending = [group]
    step = 0
    while pending:
        part = pending.pop()
        step += 1
        part_tag = "%s_%d" % (tag, step)
        result = run_proof(args, libs, work, part_tag, src, top, sets, [(d, v) for _, d, v in part])
        if result == "failed" and len(part) > 1:
            pending += [part[:len(part) // 2], part[len(part) // 2:]]
        elif result == "failed":
            failing.append(part[0][0])
        elif result != "proved":
            return failing, "proof %s (log %s.log)" % (result, os.path.join(work, part_tag))
    return failing, None


def waived(waivers, name, flop):
    return [w for w in waivers if fnmatch.fnmatchcase(module_path(name), w[0]) and fnmatch.fnmatchcase(flop, w[1])]


def check_module(args, libs, work, waivers, index, name, text):
    """Returns (name, reset flops, flops reset, failing flop names, error).
    The flops outside the waivers are proved at once, and in halves only when
    that fails. The waived ones are proved flop by flop."""
    flops = FLOP_RE.findall(text)
    if not flops:
        return name, 0, 0, [], None
    ties = {m.group(2): "0" if m.group(1) == "LO" else "1" for m in TIE_RE.finditer(text)}
    sets = [r for r in RESETS if re.search(r"\binput\s+%s\s*;" % r, text)]
    src = os.path.join(work, "m%03d.v" % index)
    with open(src, "w") as f:
        f.write(text + "\n")
    failing = []
    plain = []
    excused = []
    for _cell, flop, _kind, _pol, value, _clk, d, qpin in flops:
        if qpin != "Q":
            return name, len(flops), 0, [], "flop %s drives QN, which the proof does not model" % flop
        if d in ties:
            if ties[d] != value:
                failing.append(flop)
        else:
            (excused if waived(waivers, name, flop) else plain).append((flop, d, value))
    if (plain or excused) and not sets:
        return name, len(flops), 0, failing, "no reset input among %s" % ", ".join(RESETS)
    tag = "m%03d" % index
    if plain:
        found, error = prove_halves(args, libs, work, tag, src, name, sets, plain)
        failing += found
        if error:
            return name, len(flops), 0, failing, error
    if excused:
        each = run_each(args, libs, work, tag + "_each", src, name, sets, [(d, v) for _, d, v in excused])
        if each is None:
            return name, len(flops), 0, failing, "flop by flop proof did not finish (log %s_each.log)" % (
                os.path.join(work, tag))
        failing += [flop for (flop, _, _), r in zip(excused, each) if r == "failed"]
    return name, len(flops), len(flops) - len(failing), failing, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--lib", nargs="+", required=True, help="ASAP7 Liberty files (SEQ ones are read as black boxes)")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    libs = {"comb": [l for l in args.lib if "_SEQ_" not in l], "seq": [l for l in args.lib if "_SEQ_" in l]}
    if not libs["comb"] or not libs["seq"]:
        print("reset-proof: Liberty files missing")
        return 1
    os.makedirs(args.work, exist_ok=True)
    text = open(args.netlist).read()
    modules = [((m.group(1)[1:] if m.group(1).startswith("\\") else m.group(1)), m.group(0))
               for m in MODULE_RE.finditer(text)]
    all_flops = len(ANY_FLOP_RE.findall(text))
    named = len(re.findall(r"\$_SDFFC?E?_P[NP][01][NP]?_\s*\(", text))
    if not modules:
        print("reset-proof: no module in %s" % args.netlist)
        return 1

    waivers = []
    for line in open(args.waivers):
        line = line.split("#", 1)[0].strip()
        if line:
            path, flop = line.split()[:2]
            waivers.append([path, flop, 0])

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda im: check_module(args, libs, args.work, waivers, im[0], *im[1]),
                                enumerate(modules)))

    status = 0
    total = proved = n_waived = 0
    unwaived = []
    for name, count, good, failing, error in results:
        total += count
        proved += good
        if error:
            print("reset-proof: %s: %s" % (module_path(name), error))
            status = 1
        for flop in failing:
            hit = waived(waivers, name, flop)
            for w in hit:
                w[2] += 1
            if hit:
                n_waived += 1
            else:
                unwaived.append("%s %s" % (module_path(name), flop))
    for flop in unwaived:
        print("reset-proof: NOT RESET %s" % flop)
    for path, flop, hits in waivers:
        if hits == 0:
            print("reset-proof: waiver '%s %s' matches no failing flop" % (path, flop))
            status = 1
    if total == 0:
        print("reset-proof: no flop mapped with a reset in %s" % args.netlist)
        status = 1
    # Every flop named with a reset must be one the proof read
    if named != total:
        print("reset-proof: %d flops are named with a reset but %d were read" % (named, total))
        status = 1
    if unwaived:
        status = 1
    print("reset-proof: %d modules, %d flops, %d mapped with a reset: %d reset, %d waived, %d not reset"
          % (len(modules), all_flops, total, proved, n_waived, len(unwaived)))
    print("RESETPROOF %s" % ("PASSED" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
