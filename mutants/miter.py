#!/usr/bin/env python3
"""Write an equivalence harness and its sby task for one mutant row into formal/mutants.

The harness drives the design and the mutant copy from the same inputs, starts in reset and asserts
every output equal out of reset. --when out=qualifier compares an output only while the qualifier
output of the design is high, for an output that its readers take only then. --param sets a
parameter of both copies. --files lists the RTL files the module needs besides plt_pkg.sv.
"""
import argparse
import csv
import re
from pathlib import Path

root = Path(__file__).resolve().parent.parent


def ports_of(text, module):
    start = re.search(rf"\bmodule\s+{module}\b", text).start()
    body = text[start:text.index(");", start)]
    params = body[:body.index("(\n    input") if "(\n    input" in body else 0]
    ports = []
    for line in body.splitlines():
        match = re.match(r"\s*(input|output)\s+(.*?)\s*(\w+)\s*,?\s*(//.*)?$", line)
        if match:
            kind = re.sub(r"\s+", " ", match.group(2)).strip()
            kind = re.sub(r"\[\s*", "[", re.sub(r"\s*\]", "]", kind))
            ports.append((match.group(1), kind, match.group(3)))
    localparams = re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^,\n]+),?", params)
    return ports, localparams


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--when", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--files", default="")
    parser.add_argument("--sby-script", action="append", default=[])
    args = parser.parse_args()

    row = next(r for r in csv.DictReader(open(root / "mutants" / "table.csv")) if r["id"] == args.id)
    module = row["file"][:-3]
    ports, localparams = ports_of((root / "rtl" / row["file"]).read_text(), module)
    when = dict(item.split("=") for item in args.when)
    params = [item.split("=", 1) for item in args.param]
    name = args.id.lower()

    lines = [f"// Equivalence of mutant {args.id} in {module}.", f"module {name}_miter",
             "  import plt_pkg::*;"]
    header = [f"    parameter int unsigned {key} = {value}" for key, value in params]
    header += [f"    localparam int unsigned {key} = {value.strip()}" for key, value in localparams
               if key not in dict(params)]
    if header:
        lines.append("#(\n" + ",\n".join(header) + "\n)")
    lines.append("(")
    lines.append(",\n".join(f"    input {kind} {port}" for direction, kind, port in ports
                            if direction == "input"))
    lines.append(");\n")
    for direction, kind, port in ports:
        if direction == "output":
            lines.append(f"  {kind} gold_{port}, gate_{port};")
    lines.append("")
    for copy, target in (("gold", module), ("gate", f"{module}_mutant")):
        if params:
            lines.append(f"  {target} #(")
            lines.append(",\n".join(f"      .{key}({key})" for key, _ in params))
            lines.append(f"  ) u_{copy} (")
        else:
            lines.append(f"  {target} u_{copy} (")
        lines.append(",\n".join(f"      .{port}({port})" if direction == "input"
                                else f"      .{port}({copy}_{port})" for direction, _, port in ports))
        lines.append("  );\n")
    lines.append("""  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // OUTPUTS
  always_comb begin
    if (rst_ni) begin""")
    for direction, _, port in ports:
        if direction != "output":
            continue
        if port in when:
            lines.append(f"      assert (!gold_{when[port]} || (gold_{port} == gate_{port}));")
        else:
            lines.append(f"      assert (gold_{port} == gate_{port});")
    lines.append("    end\n  end\n\nendmodule\n")
    (root / "formal" / "mutants" / f"{name}_miter.sv").write_text("\n".join(lines))

    files = ["plt_pkg.sv"] + [f for f in args.files.split(",") if f] + [row["file"], f"{module}_mutant.sv",
                                                                       f"{name}_miter.sv"]
    script = [f"read_slang -D SYNTHESIS -D FORMAL -I. {' '.join(files)} --top {name}_miter",
              f"prep -top {name}_miter", "memory_map", "setundef -zero -init"] + args.sby_script
    sby = ["[options]", "mode prove", "", "[engines]", "abc pdr", "", "[script]"] + script + [
        "", "[files]", "plt_assert.svh"] + files
    (root / "formal" / "mutants" / f"{name}.sby").write_text("\n".join(sby) + "\n")


if __name__ == "__main__":
    main()
