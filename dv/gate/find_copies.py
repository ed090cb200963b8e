"""Finds the three flops of one configuration bit in the synthesized netlist and writes their
instance paths as macros for the upset test."""

import argparse
import re
import sys

# Synthesis keeps some modules, so the flops sit in one module of a hierarchical netlist. Inside
# a module, the hierarchy that was flattened into it is joined with dots in one escaped name.
MODULE = re.compile(r"^module\s+(\S+)\s*\((.*?)^endmodule", re.MULTILINE | re.DOTALL)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
COPY = re.compile(r"\\(\S*u_cfg_tmr\.copy([012])_q\[(\d+)\]\S*)")
PIN = re.compile(r"\.(\w+)\s*\(")


def instance_path(modules, top, target):
    """Instance names from the top module down to the target module, or None."""
    if top == target:
        return []
    for cell, name, _ in modules.get(top, []):
        if cell in modules:
            below = instance_path(modules, cell, target)
            if below is not None:
                return [name] + below
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="plt_top")
    parser.add_argument("--bit", type=int, help="configuration bit, the highest one by default")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()
    modules = {match[1]: INSTANCE.findall(match[2]) for match in MODULE.finditer(text)}
    if args.top not in modules:
        sys.exit(f"no module {args.top} in {args.netlist}")

    flops = {}
    for module, instances in modules.items():
        for cell, name, body in instances:
            match = COPY.fullmatch(name)
            if match is None:
                continue
            if {"D", "QN"} - set(PIN.findall(body)):
                sys.exit(f"flop {match[1]} ({cell}) has no D and QN pins")
            flops[(int(match[3]), int(match[2]))] = (module, match[1])

    bits = sorted({bit for bit, _ in flops})
    if not bits:
        sys.exit(f"no configuration copy flops found in {args.netlist}")
    holders = {module for module, _ in flops.values()}
    if len(holders) != 1:
        sys.exit(f"configuration copy flops found in {len(holders)} modules: {sorted(holders)}")
    bit = bits[-1] if args.bit is None else args.bit
    missing = [copy for copy in range(3) if (bit, copy) not in flops]
    if missing:
        sys.exit(f"configuration bit {bit} has no flop in copies {missing}")
    path = instance_path(modules, args.top, holders.pop())
    if path is None:
        sys.exit(f"the module of the configuration copy flops is not below {args.top}")

    # An escaped name ends at the space that every use of the macro must keep.
    scope = ".".join(["tb_top.u_dut"] + [name + " " if name.startswith("\\") else name for name in path])
    with open(args.output, "w") as handle:
        handle.write(f"`define GATE_UPSET_BIT {bit}\n")
        for copy in range(3):
            handle.write(f"`define GATE_COPY{copy} {scope}.\\{flops[(bit, copy)][1]} \n")
    print(f"configuration bit {bit}: flops of copies 0, 1 and 2 found below {scope}, "
          f"{len(bits)} bits in all")


if __name__ == "__main__":
    main()
