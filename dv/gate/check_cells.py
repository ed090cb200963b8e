"""Writes an Icarus testbench that compares the cell models made from the Liberty files with the
stock ASAP7 models, for every cell type that the netlist uses."""

import argparse
import random
import re
import sys

CELL = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+\S+\s*\(", re.MULTILINE)
MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", re.MULTILINE | re.DOTALL)
PORT = re.compile(r"^\s*(input|output)\s+(\w+)\s*;", re.MULTILINE)
FLOP_STEPS = 4000


def combinational(name, inputs, outputs):
    lines = [f"  // {name}", "  for (vector = 0; vector < %d; vector = vector + 1) begin" % (1 << len(inputs))]
    for index, pin in enumerate(inputs):
        lines.append(f"    {name}_{pin} = vector[{index}];")
    lines.append("    #1;")
    for pin in outputs:
        lines.append(f"    compare(\"{name}\", \"{pin}\", {name}_lib_{pin}, {name}_stock_{pin});")
    lines.append("  end")
    return lines


def sequential(name, inputs, outputs, generator):
    # Start in reset where the cell has one, then walk random pin changes. The clock never moves in
    # the same step as another pin, because the stock models would race on it.
    lines = [f"  // {name}", "    changes = 0;"]
    data = [pin for pin in inputs if pin != "CLK"]
    levels = {pin: 0 if pin in ("RESETN", "SETN") else 1 for pin in data}
    for pin in data:
        lines.append(f"    {name}_{pin} = 1'b{levels[pin]};")
    lines.append(f"    {name}_CLK = 1'b0;")
    lines.append("    #1;")
    lines.append(f"    {name}_CLK = 1'b1;")
    lines.append("    #1;")
    for step in range(FLOP_STEPS):
        edits = []
        if generator.random() < 0.5:
            lines.append(f"    {name}_CLK = ~{name}_CLK; #1;")
            for pin in outputs:
                lines.append(f"    compare(\"{name}\", \"{pin}\", {name}_lib_{pin}, {name}_stock_{pin});")
            continue
        for pin in data:
            if pin in ("RESETN", "SETN"):
                level = 0 if generator.random() < 0.08 else 1
            else:
                level = generator.randint(0, 1)
            if level != levels[pin]:
                levels[pin] = level
                edits.append(f"{name}_{pin} = 1'b{level};")
        if not edits:
            continue
        lines.append("    " + " ".join(edits) + " #1;")
        for pin in outputs:
            lines.append(f"    compare(\"{name}\", \"{pin}\", {name}_lib_{pin}, {name}_stock_{pin});")

    # A flop that barely moves would pass without showing anything.
    lines.append(f"    if (changes < {FLOP_STEPS // 20}) begin")
    lines.append("      errors = errors + 1;")
    lines.append(f"      $display(\"ERROR {name}: the output changed only %0d times\", changes);")
    lines.append("    end")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("models", help="cell models written by yosys from the Liberty files")
    parser.add_argument("testbench", help="testbench to write")
    parser.add_argument("renamed", help="copy of the models with a lib_ prefix, to write")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        used = sorted(set(CELL.findall(handle.read())))
    with open(args.models) as handle:
        text = handle.read()
    modules = {match[1]: match for match in MODULE.finditer(text)}
    if not used:
        sys.exit(f"no ASAP7 cells found in {args.netlist}")
    missing = [name for name in used if name not in modules]
    if missing:
        sys.exit(f"no model made for {', '.join(missing)}")

    renamed = []
    for name in used:
        renamed.append(re.sub(r"^module\s+" + name, "module lib_" + name, modules[name][0]))
    with open(args.renamed, "w") as handle:
        handle.write("\n\n".join(renamed) + "\n")

    generator = random.Random(7)
    declarations = []
    body = []
    flops = 0
    for name in used:
        ports = PORT.findall(modules[name][3])
        inputs = [pin for direction, pin in ports if direction == "input"]
        outputs = [pin for direction, pin in ports if direction == "output"]
        if not outputs:
            sys.exit(f"{name} has no output in the models")
        for pin in inputs:
            declarations.append(f"  reg {name}_{pin};")
        for pin in outputs:
            declarations.append(f"  wire {name}_lib_{pin}, {name}_stock_{pin};")
        for prefix, side in (("lib_", "lib"), ("", "stock")):
            pins = [f".{pin}({name}_{pin})" for pin in inputs]
            pins += [f".{pin}({name}_{side}_{pin})" for pin in outputs]
            declarations.append(f"  {prefix}{name} u_{side}_{name} ({', '.join(pins)});")
        if "CLK" in inputs:
            flops += 1
            body += sequential(name, inputs, outputs, generator)
        else:
            body += combinational(name, inputs, outputs)

    with open(args.testbench, "w") as handle:
        handle.write("`timescale 1ns/10ps\n")
        handle.write("module tb_gate_cells;\n")
        handle.write("\n".join(declarations) + "\n")
        handle.write("  integer vector;\n  integer checks;\n  integer errors;\n  integer changes;\n  reg last;\n\n")
        handle.write("  task compare(input [8*32-1:0] cell_type, input [8*8-1:0] pin, input lib, input stock);\n")
        handle.write("    begin\n      checks = checks + 1;\n")
        handle.write("      if (lib !== last) changes = changes + 1;\n      last = lib;\n")
        handle.write("      if (lib !== stock || lib === 1'bx || lib === 1'bz) begin\n        errors = errors + 1;\n")
        handle.write("        if (errors <= 20) $display(\"ERROR %0s.%0s: %b from the Liberty model, %b from the stock model\",\n")
        handle.write("                                   cell_type, pin, lib, stock);\n")
        handle.write("      end\n    end\n  endtask\n\n")
        handle.write("  initial begin\n    checks = 0;\n    errors = 0;\n    changes = 0;\n")
        handle.write("\n".join(body) + "\n")
        handle.write(f"    if (errors == 0) $display(\"PASS gate cells: {len(used)} cell types, {flops} flops, %0d checks\", checks);\n")
        handle.write(f"    else $display(\"FAIL gate cells: %0d of %0d checks differ\", errors, checks);\n")
        handle.write("    $finish;\n  end\n\nendmodule\n")
    print(f"{len(used)} cell types in {args.netlist}")


if __name__ == "__main__":
    main()
