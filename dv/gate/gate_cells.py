#!/usr/bin/env python3
# ============================================================================
# gate_cells.py : two-state ASAP7 cell models from the Liberty files
# ============================================================================
"""Write one-assign models of the ASAP7 standard cells for Verilator.

The flow's Verilog models describe every cell with primitives, UDP flops,
delayed nets and specify blocks. Verilator needs several of them per cell,
which for a netlist of some 100,000 cells or more dominates its front end.
This script reads the pin functions and flop groups of the Liberty files and
writes each cell as one continuous assignment, or one clocked process for an
edge-triggered flop without set or reset. Cells it cannot express (latches,
flops with set or reset, clock gates) are left out, so a netlist using them
fails to build instead of simulating wrongly.

With --check it also writes an Icarus testbench that drives every emitted cell
and the flow's own model of the same cell with every input combination (and,
for a flop, a fixed sequence of data and clock edges) and compares the
outputs. The models are generated files and are not committed.
"""

import argparse
import gzip
import json
import re
import sys
from pathlib import Path



# ----------------------------------------------------------------------------
# Liberty reader
# ----------------------------------------------------------------------------
# Only the attributes the models need are read: pin direction and function,
# the flop group, and the markers of cells that are left out.
CELL = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", re.M)
PIN = re.compile(r"^\s*pin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{", re.M)
DIRECTION = re.compile(r"\bdirection\s*:\s*\"?(\w+)")
FUNCTION = re.compile(r"(?<![A-Za-z0-9_])function\s*:\s*\"([^\"]*)\"")
FLOP = re.compile(r"^\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{([^}]*)\}", re.M)
ATTRIBUTE = re.compile(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
LEFT_OUT = re.compile(r"^\s*(latch|statetable|bus|bundle|clock_gating_integrated_cell)\b", re.M)


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []


def library_cells(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as handle:
        text = handle.read()
    starts = [match for match in CELL.finditer(text)]
    for index, match in enumerate(starts):
        body = text[match.end():starts[index + 1].start() if index + 1 < len(starts) else len(text)]
        cell = Group("cell", [match.group(1)])
        left_out = LEFT_OUT.search(body)
        if left_out:
            cell.groups.append(Group(left_out.group(1), []))
        for flop in FLOP.finditer(body):
            group = Group("ff", [flop.group(1), flop.group(2)])
            group.attrs = dict(ATTRIBUTE.findall(flop.group(3)))
            cell.groups.append(group)
        pins = list(PIN.finditer(body))
        for number, pin in enumerate(pins):
            end = pins[number + 1].start() if number + 1 < len(pins) else len(body)
            segment = body[pin.end():end]
            group = Group("pin", [pin.group(1)])
            direction = DIRECTION.search(segment)
            if direction:
                group.attrs["direction"] = direction.group(1)
            function = FUNCTION.search(segment)
            if function:
                group.attrs["function"] = function.group(1)
            cell.groups.append(group)
        yield cell


# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
def expression(function, names):
    text = function.replace("!", "~").replace("*", "&").replace("+", "|")
    for word in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", text):
        if word not in names:
            raise ValueError(f"unknown name {word} in '{function}'")
    if re.search(r"[^A-Za-z0-9_~&|^() ]", text):
        raise ValueError(f"unsupported operator in '{function}'")
    if re.search(r"[A-Za-z0-9_)]\s+[A-Za-z_(~]", text):
        raise ValueError(f"implicit AND in '{function}'")
    return text.strip()


def cell_model(cell):
    """Returns (module text, inputs, outputs, clock) or raises ValueError."""
    name = cell.args[0]
    pins = [group for group in cell.groups if group.kind == "pin"]
    inputs = [pin.args[0] for pin in pins if pin.attrs.get("direction") == "input"]
    outputs = [pin for pin in pins if pin.attrs.get("direction") == "output"]
    others = [pin for pin in pins if pin.attrs.get("direction") not in ("input", "output")]
    if others or not outputs:
        raise ValueError("pin without input or output direction")
    if any(group.kind in ("latch", "statetable", "bus", "bundle") for group in cell.groups):
        raise ValueError("latch, state table or bus")
    if any(group.kind == "clock_gating_integrated_cell" for group in cell.groups):
        raise ValueError("clock gate")

    lines = [f"module {name} ("]
    ports = [f"    input  {pin}" for pin in inputs]
    ports += [f"    output {pin.args[0]}" for pin in outputs]
    lines.append(",\n".join(ports))
    lines.append(");")

    names = set(inputs)
    clock = None
    flops = [group for group in cell.groups if group.kind == "ff"]
    if len(flops) > 1:
        raise ValueError("more than one flop")
    if flops:
        flop = flops[0]
        if any(key in flop.attrs for key in ("clear", "preset")):
            raise ValueError("flop with set or reset")
        state, inverse = flop.args
        clocked_on = flop.attrs["clocked_on"].strip()
        match = re.fullmatch(r"(!?)([A-Za-z_][A-Za-z0-9_]*)", clocked_on)
        if not match or match.group(2) not in inputs:
            raise ValueError(f"clock '{clocked_on}'")
        edge = "negedge" if match.group(1) else "posedge"
        clock = match.group(2)
        lines.append(f"  reg {state};")
        lines.append(f"  always @({edge} {clock}) {state} <= {expression(flop.attrs['next_state'], names)};")
        lines.append(f"  wire {inverse} = ~{state};")
        names |= {state, inverse}

    for pin in outputs:
        function = pin.attrs.get("function")
        if function is None:
            raise ValueError(f"output {pin.args[0]} without function")
        if function.strip() in ("0", "1"):
            value = "1'b" + function.strip()
        else:
            value = expression(function, names)
        lines.append(f"  assign {pin.args[0]} = {value};")
    lines.append("endmodule")
    table = {"inputs": inputs, "outputs": {}}
    if flops:
        table["flop"] = {"state": state, "inverse": inverse, "edge": edge, "clock": clock,
                         "next": expression(flop.attrs["next_state"], set(inputs))}
    for line in lines:
        match = re.fullmatch(r"  assign (\w+) = (.*);", line)
        if match:
            table["outputs"][match.group(1)] = match.group(2)
    return "\n".join(lines) + "\n", inputs, [pin.args[0] for pin in outputs], clock, table


# ----------------------------------------------------------------------------
# Model check against the flow's Verilog models
# ----------------------------------------------------------------------------
def check_bench(models):
    """Icarus testbench: every generated model (renamed with a suffix) beside
    the flow's model of the same cell, over every input combination."""
    lines = ["`timescale 1ns/10ps", "module gate_cells_check;", "  integer errors = 0;",
             "  integer cells = 0;"]
    tasks = []
    for index, (name, inputs, outputs, clock) in enumerate(models):
        width = len(inputs)
        data = [pin for pin in inputs if pin != clock]
        lines.append(f"  reg [{max(width, 1) - 1}:0] in{index};")
        for side in ("ref", "gen"):
            lines.append(f"  wire [{len(outputs) - 1}:0] {side}{index};")
        connect = ", ".join(f".{pin}(in{index}[{position}])" for position, pin in enumerate(inputs))
        for side, module in (("ref", name), ("gen", name + "_gen")):
            pins = connect + (", " if connect else "")
            pins += ", ".join(f".{pin}({side}{index}[{position}])" for position, pin in enumerate(outputs))
            lines.append(f"  {module} u_{side}{index} ({pins});")
        body = [f"    cells = cells + 1;"]
        if clock is None:
            body.append(f"    for (v = 0; v < {1 << width}; v = v + 1) begin")
            body.append(f"      in{index} = v; #1;")
            body.append(f"      if (ref{index} !== gen{index}) begin errors = errors + 1;"
                        f" $display(\"MISMATCH {name} inputs %b: flow %b, generated %b\","
                        f" in{index}, ref{index}, gen{index}); end")
            body.append("    end")
        else:
            clock_bit = inputs.index(clock)
            # The flop sees each data combination at both clock levels, and is
            # compared after every edge once both models hold a known state
            # Data changes one time unit before each clock edge
            body.append(f"    in{index} = 0; #1;")
            body.append(f"    for (v = 0; v < {4 << len(data)}; v = v + 1) begin")
            body.append(f"      clock_level = in{index}[{clock_bit}];")
            body.append(f"      in{index} = (v * 37) ^ (v >> 3);")
            body.append(f"      in{index}[{clock_bit}] = clock_level; #1;")
            body.append(f"      in{index}[{clock_bit}] = ~clock_level; #1;")
            body.append(f"      if (v > 3 && ref{index} !== gen{index}) begin errors = errors + 1;"
                        f" $display(\"MISMATCH {name} step %0d: flow %b, generated %b\","
                        f" v, ref{index}, gen{index}); end")
            body.append("    end")
        tasks.append("\n".join(body))
    lines.append("  integer v;")
    lines.append("  reg clock_level;")
    lines.append("  initial begin")
    lines.extend(tasks)
    lines.append("    if (errors == 0) $display(\"CELLS PASSED: %0d cells\", cells);")
    lines.append("    else $display(\"CELLS FAILED: %0d mismatches\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lib", nargs="+", type=Path, required=True, help="Liberty files")
    parser.add_argument("--out", type=Path, required=True, help="generated models")
    parser.add_argument("--check", type=Path, help="also write the Icarus model check here")
    parser.add_argument("--table", type=Path, help="also write the cell functions as JSON")
    args = parser.parse_args()

    texts = []
    tables = {}
    checked = []
    skipped = []
    for path in args.lib:
        for cell in library_cells(path):
            try:
                text, inputs, outputs, clock, table = cell_model(cell)
            except (ValueError, KeyError) as problem:
                skipped.append(f"{cell.args[0]}: {problem}")
                continue
            texts.append(text)
            checked.append((cell.args[0], inputs, outputs, clock))
            tables[cell.args[0]] = table

    if not texts:
        sys.exit("gate_cells: no cell read")
    header = ("// Generated by dv/gate/gate_cells.py from the ASAP7 Liberty files, do not edit\n"
              "// Left out: " + ("; ".join(skipped) if skipped else "none") + "\n")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(header + "\n".join(texts))
    if args.table:
        args.table.write_text(json.dumps(tables, indent=1, sort_keys=True) + "\n")
    if args.check:
        renamed = [re.sub(r"^module (\S+) \(", r"module \1_gen (", text, count=1) for text in texts]
        args.check.write_text(header + "\n".join(renamed) + "\n" + check_bench(checked))
    print(f"gate_cells: {len(texts)} cells written, {len(skipped)} left out")


if __name__ == "__main__":
    main()
