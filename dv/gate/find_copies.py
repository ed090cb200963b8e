"""Finds the three flops of one configuration bit in the synthesized netlist and writes their
instance paths as macros for the upset test."""

import argparse
import re
import sys

# The flow flattens the design, so an instance name holds its hierarchy joined with dots.
INSTANCE = re.compile(
    r"^\s*(\w+)\s+\\(u_ctl\.u_cfg_tmr\.copy([012])_q\[(\d+)\]\S*)\s*\((.*?)\);",
    re.MULTILINE | re.DOTALL,
)
PIN = re.compile(r"\.(\w+)\s*\(")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--bit", type=int, help="configuration bit, the highest one by default")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        text = handle.read()

    flops = {}
    for match in INSTANCE.finditer(text):
        cell, name, copy, bit, body = match.groups()
        if {"D", "QN"} - set(PIN.findall(body)):
            sys.exit(f"flop {name} ({cell}) has no D and QN pins")
        flops[(int(bit), int(copy))] = name

    bits = sorted({bit for bit, _ in flops})
    if not bits:
        sys.exit(f"no configuration copy flops found in {args.netlist}")
    bit = bits[-1] if args.bit is None else args.bit
    missing = [copy for copy in range(3) if (bit, copy) not in flops]
    if missing:
        sys.exit(f"configuration bit {bit} has no flop in copies {missing}")

    with open(args.output, "w") as handle:
        handle.write(f"`define GATE_UPSET_BIT {bit}\n")
        # The escaped instance name ends at the space that every use of the macro must keep.
        for copy in range(3):
            handle.write(f"`define GATE_COPY{copy} tb_top.u_dut.\\{flops[(bit, copy)]} \n")
    print(f"configuration bit {bit}: flops of copies 0, 1 and 2 found, {len(bits)} bits in all")


if __name__ == "__main__":
    main()
