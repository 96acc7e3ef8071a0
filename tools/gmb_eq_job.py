#!/usr/bin/env python3
"""eqcheck job file for one routed unit against its RTL reference."""

import argparse

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("--top", required=True)
parser.add_argument("--reference", required=True)
parser.add_argument("--netlist", required=True)
parser.add_argument("--netlist-top", help="module of the netlist, if synthesis renamed it")
parser.add_argument("--wall", type=int, default=1800)
parser.add_argument("liberty", nargs="+")
args = parser.parse_args()


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# The routed netlist is compared with registers free, because the router
# sizes and buffers but may also clone, and the reference is the RTL as
# written. The clock is the unit's only one.
boxes = args.reference + ".boxes"
print("input_paths:")
print(f"  - {quoted([args.reference, boxes])}")
print(f"  - {quoted([args.netlist, boxes])}")
print(f"verilog_design1_top: '{args.top}'")
print(f"verilog_design2_top: '{args.netlist_top or args.top}'")
print(f"liberty_files: {quoted(args.liberty)}")
print("mode: replace")
print("golden_x: free")
print("coarse_cells: true")
print("clock: ['clk']")
print(f"budget_wall_s: {args.wall}")
