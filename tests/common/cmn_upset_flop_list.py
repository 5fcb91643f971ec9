#!/usr/bin/env python3
"""Upset campaigns of echo_check and the companion blocks: lists every flop
bit of a flattened Yosys netlist (JSON) by RTL name and bit, one line
"<name> <bit>" per bit. The name is the variable the flop drives (read_slang names each
flop cell $driver$ and the variable, element or field it drives); a flop
whose Q bits carry no net of that name stops the build."""
import json
import re
import sys

FLOP_TYPES = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff",
              "$sdffe", "$sdffce", "$dffsr", "$dffsre"}

netlist, top, out_path = sys.argv[1:4]
module = json.load(open(netlist))["modules"][top]
names_of_bit = {}
for name, net in module["netnames"].items():
    step = -1 if net.get("upto", 0) else 1
    for index, bit in enumerate(net["bits"]):
        names_of_bit.setdefault(bit, {})[name] = net.get("offset", 0) + step * index
lines = set()
for cell_name, cell in module["cells"].items():
    if cell["type"] not in FLOP_TYPES:
        continue
    if not cell["type"].startswith("$") or not cell_name.startswith("$driver$"):
        sys.exit(f"flop cell {cell_name} is not named after the variable it drives")
    driven = cell_name[len("$driver$"):]
    for bit in cell["connections"]["Q"]:
        names = names_of_bit.get(bit, {})
        # An element or field of a variable: strip [index] and .field from
        # the right until the variable's own net is found.
        variable = driven
        while variable not in names and re.search(r"(\[\d+(:\d+)?\]|\.\w+)$", variable):
            variable = re.sub(r"(\[\d+(:\d+)?\]|\.\w+)$", "", variable)
        if variable not in names:
            sys.exit(f"flop cell {cell_name}: a Q bit carries no net named after {driven}")
        lines.add((variable, names[variable]))
if not lines:
    sys.exit("no flop found")
with open(out_path, "w") as out:
    for variable, index in sorted(lines):
        out.write(f"{variable} {index}\n")
print(f"{out_path}: {len(lines)} flop bits")
