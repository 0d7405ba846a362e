#!/usr/bin/env python3
"""Keep only the overrides of real parameters on a netlist's held units."""

import re
import sys


def header_parameters(rtl_files, module):
    """Return the parameters of a module's RTL header, without its localparams."""
    for path in rtl_files:
        text = open(path).read()
        match = re.search(rf"^module {module}\b(.*?)^\);", text, re.MULTILINE | re.DOTALL)
        if match:
            return set(re.findall(r"^\s*parameter\s+[^=]*?\b(\w+)\s*=", match.group(1), re.MULTILINE))
    return None


def main():
    netlist, rtl_list = sys.argv[1], sys.argv[2]
    rtl_files = [line.split("#")[0].strip() for line in open(rtl_list)]
    rtl_files = [name for name in rtl_files if name]
    text = open(netlist).read()
    known = {}
    pieces = []
    position = 0
    dropped = 0

    # Walk each instance that overrides parameters
    for match in re.finditer(r"^(\s*)(\w+) #\(\n", text, re.MULTILINE):
        module = match.group(2)
        end = text.index("\n  )", match.end())
        if module not in known:
            known[module] = header_parameters(rtl_files, module)
        allowed = known[module]
        if allowed is None:
            continue
        overrides = [line for line in text[match.end():end].split("\n") if line.strip()]
        kept = [line.rstrip(",") for line in overrides if re.match(r"\s*\.(\w+)\(", line).group(1) in allowed]
        dropped += len(overrides) - len(kept)
        pieces.append(text[position:match.end()])
        pieces.append(",\n".join(kept))
        position = end
    pieces.append(text[position:])
    with open(netlist, "w") as handle:
        handle.write("".join(pieces))
    print(f"bal_gls_params: {netlist}: {dropped} overrides of local or package parameters dropped")
    return 0


if __name__ == "__main__":
    sys.exit(main())
