#!/usr/bin/env python3

import argparse
import random
import re
import sys

from x_reset import NetlistError, module_lines

# A flop of the netlist, with its instance name as the netlist writes it (escaped names end in a space)
FLOP = re.compile(r"^\s*(DFF\w+)\s+(\\\S+ |\w+)\s*\(")


def read_flops(netlist, top):
    try:
        return [match.group(2) for line in module_lines(netlist, top) if (match := FLOP.match(line))]
    except NetlistError as error:
        raise SystemExit(f"flop_init: {error}")


def main():
    parser = argparse.ArgumentParser(description="Power-up values for every flop of a netlist: each D input "
                                     "is forced to a random bit until the release time, so the flops leave "
                                     "the first clock edges with 0 or 1 in place of X.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seed", required=True, help="seed name; the same name gives the same values")
    parser.add_argument("--release-ps", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    flops = read_flops(args.netlist, args.top)
    if not flops:
        raise SystemExit(f"flop_init: no flop in {args.top}")
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        out.write(f"// Written by dv/gate/flop_init.py from {args.netlist}, seed {args.seed}\n")
        out.write("`timescale 1ps/1ps\nmodule tnb_gate_init;\n  initial begin\n")
        for flop in flops:
            out.write(f"    force {args.top}.{flop}.D = 1'b{rng.getrandbits(1)};\n")
        out.write(f"    #{args.release_ps};\n")
        for flop in flops:
            out.write(f"    release {args.top}.{flop}.D;\n")
        out.write("  end\nendmodule\n")
    print(f"flop_init: {len(flops)} flops of {args.top}, seed {args.seed}, released at {args.release_ps} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
