#!/usr/bin/env python3
"""Split a hierarchical netlist into one file per module."""

import os
import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^(\s+)(\\\S+|\w+)(\s+(?:\\\S+|\w+)\s+\()")


def main():
    netlist, top, name, folder = sys.argv[1:5]
    os.makedirs(folder, exist_ok=True)

    # Name each module after the new top and its position
    names = {}
    parts = 0
    with open(netlist) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                old = match.group(1)
                if old == top:
                    names[old] = name
                else:
                    names[old] = f"{name}_part{parts}"
                    parts += 1
    if top not in names:
        print(f"bal_gls_split: no module {top} in {netlist}")
        return 1

    # Copy each module to its own file under its new name
    output = None
    with open(netlist) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                new = names[match.group(1)]
                output = open(f"{folder}/{new}.v", "w")
                line = f"module {new} " + line[match.end(1):].lstrip()
            elif output is None:
                continue
            else:
                match = INSTANCE.match(line)
                if match and match.group(2) in names:
                    line = match.group(1) + names[match.group(2)] + line[match.end(2):]
            output.write(line)
            if line.startswith("endmodule"):
                output.close()
                output = None

    for new in names.values():
        print(new)
    return 0


if __name__ == "__main__":
    sys.exit(main())
