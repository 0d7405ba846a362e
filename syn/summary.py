#!/usr/bin/env python3
"""Print the synthesis and layout result tables."""

import json
import os
import re
import sys

PNR_KEYS = ["cells", "macros", "area", "utilization"] + [
    f"{kind}_{check}_{corner}"
    for corner in ("WC", "BC")
    for check in ("setup", "hold")
    for kind in ("wns", "tns")
] + ["unrouted", "drc", "wall_s", "peak_kb"]


# Blackboxes mapped once per parameter set, named by these parameters
VARIANTS = {
    "bal_ecn": ("BUBBLE_ROWS", "BUBBLE_COLS"),
    "bal_ram_1r1w": ("WIDTH", "DEPTH"),
    "bal_ram_sp": ("WIDTH", "DEPTH"),
    "bal_rotate": ("LANES", "WIDTH", "BACK"),
}


def parameter_value(text):
    """Return the value of a netlist constant such as 32'd16 or 1'h1."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)|(\d+)", text.strip())
    if not match:
        raise ValueError(f"unparsed parameter value {text}")
    if match.group(3):
        return int(match.group(3))
    return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(1)])


def variant_shapes(folder, module):
    """Return the shapes of a blackbox's instances in a netlist, with their counts.

    synth.tcl names each shape's blackbox after its parameters (bal_ram_1r1w_48x384).
    """
    netlists = [name for name in os.listdir(folder) if name.endswith(".v") and not name.endswith(("_timing.v", "_boundary.v"))]
    if len(netlists) != 1:
        raise ValueError(f"{folder}: expected one netlist, found {len(netlists)}")
    text = open(f"{folder}/{netlists[0]}").read()
    if re.search(rf"^\s*{module}\s", text, re.MULTILINE):
        raise ValueError(f"{folder}: {module} instance without a shape name")
    shapes = {}
    for match in re.finditer(rf"^\s*({module}_(\d+(?:x\d+)*))\s", text, re.MULTILINE):
        name = match.group(1)
        values = [int(value) for value in match.group(2).split("x")]
        if len(values) != len(VARIANTS[module]):
            raise ValueError(f"{folder}: {name} does not name every parameter of {module}")
        shape = tuple(zip(VARIANTS[module], values))
        count, _ = shapes.get(name, (0, shape))
        shapes[name] = (count + 1, shape)
    return shapes


def boundary_netlist(folder, top):
    """Write the unit's netlist without the parameters of its held units, which the reader refuses."""
    text = open(f"{folder}/{top}.v").read()
    pieces = []
    position = 0
    for match in re.finditer(r"^(\s*\w+)\s*#\(", text, re.MULTILINE):
        depth = 1
        end = match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[end], 0)
            end += 1
        pieces.append(text[position:match.start()] + match.group(1))
        position = end
    pieces.append(text[position:])
    with open(f"{folder}/{top}_boundary.v", "w") as handle:
        handle.write("".join(pieces))
    return 0


def held_units(folder):
    """Print the units that a unit holds as blackboxes."""
    design = json.load(open(f"{folder}/stat.json"))["design"]
    for cell_type in sorted(design["num_cells_by_type"]):
        if cell_type.startswith("bal_") and "$" not in cell_type:
            print(cell_type)
    return 0


def boundary_table(work, builds, parents):
    """Print the timing of each holding unit with the units it holds as models."""
    status = 0
    print("Timing across unit boundaries, held units as extracted models (slack ps)")
    for build in builds.split():
        for name in parents:
            try:
                lines = [line.split() for line in open(f"{work}/{build}/{name}/boundary.txt")]
            except OSError:
                print(f"  {build:<6} {name:<10} FAIL no boundary timing")
                status = 1
                continue
            figures = {line[0]: line[1:] for line in lines if line[0] != "path"}
            if "wns" not in figures:
                print(f"  {build:<6} {name:<10} FAIL boundary timing report incomplete")
                status = 1
                continue
            wns = float(figures["wns"][0])
            if wns < 0.0:
                status = 1
            print(f"  {build:<6} {name:<10} WNS {wns:>8.1f} TNS {float(figures['tns'][0]):>10.1f}")
            for slack, start, end in [line[1:] for line in lines if line[0] == "path"][:3]:
                print(f"  {'':<17} {float(slack):>8.1f} {start} -> {end}")
    return status


def variant_counts(folder, module):
    """Count the instances of a blackbox in a netlist per parameter set."""
    return {name: count for name, (count, _) in variant_shapes(folder, module).items()}


def list_shapes(folder, modules):
    """Print each distinct parameter set of the modules as a unit to map."""
    for module in modules:
        for name, (_, shape) in sorted(variant_shapes(folder, module).items()):
            print(name, module, " ".join(f"{key} {value}" for key, value in shape))
    return 0


# Blackboxes of the core that are mapped once per shape after the core
SHAPED_IN_CORE = ("bal_ram_1r1w", "bal_ram_sp", "bal_rotate")


def unit_name(cell_type):
    """Return the unit a cell type was elaborated from, if any."""
    match = re.search(r"(bal_[a-z0-9_]+)", cell_type)
    return match.group(1) if match else None


def read_unit(folder, order):
    """Return the figures of one synthesized unit, or its failure."""
    try:
        status = open(f"{folder}/status").read().strip()
    except OSError:
        return {"status": "not run"}
    if status != "ok":
        return {"status": status}
    design = json.load(open(f"{folder}/stat.json"))["design"]
    unit = {"status": "ok", "cells": 0, "macros": 0, "flops": 0, "children": {}, "paths": []}
    unit["area"] = design["area"]
    for cell_type, count in design["num_cells_by_type"].items():
        # Submodules kept in the unit's netlist are counted in their cells already
        if "$" in cell_type:
            continue
        name = unit_name(cell_type)
        if cell_type in VARIANTS:
            return {"status": f"{cell_type} instance without a shape name"}
        if name and name.startswith(tuple(module + "_" for module in VARIANTS)) and name not in order:
            return {"status": f"{name} is not a unit of the flow"}
        if name in order:
            unit["children"][name] = unit["children"].get(name, 0) + count
        elif cell_type.startswith("fake"):
            unit["macros"] += count
        else:
            unit["cells"] += count
            if "DFF" in cell_type:
                unit["flops"] += count
    for line in open(f"{folder}/timing.txt"):
        key, *values = line.split()
        if key == "path":
            unit["paths"].append(values)
        else:
            unit[key] = float(values[0])
    if "wns" not in unit:
        return {"status": "timing report incomplete"}
    try:
        unit["seconds"] = int(open(f"{folder}/seconds").read())
    except (OSError, ValueError):
        unit["seconds"] = None
    return unit


def synth_table(work, builds, base_order):
    status = 0
    for build in builds.split():
        # Put the shapes that the core holds ahead of the core
        order = list(base_order)
        core = f"{work}/{build}/bal_core"
        if os.path.exists(f"{core}/status") and open(f"{core}/status").read().strip() == "ok":
            for module in SHAPED_IN_CORE:
                order = [name for name in variant_counts(core, module) if name not in order] + order
        units = {}
        for name in order:
            folder = f"{work}/{build}/{name}"
            if not os.path.exists(f"{folder}/status") and os.path.exists(f"{work}/common/{name}/status"):
                folder = f"{work}/common/{name}"
            units[name] = read_unit(folder, order)

        # Count instances from the top down
        instances = dict.fromkeys(order, 0)
        instances["bal_top"] = 1
        for name in reversed(order):
            unit = units[name]
            for child, count in unit.get("children", {}).items():
                instances[child] += instances[name] * count

        print(f"Build {build}, slow corner, 2,777 ps")
        print(f"{'unit':<20} {'inst':>5} {'cells':>9} {'macros':>6} {'area um2':>10} {'flops':>7} {'WNS ps':>8} {'TNS ps':>11} {'time s':>7}")
        totals = {"cells": 0, "macros": 0, "area": 0.0, "flops": 0}
        for name in order:
            unit = units[name]
            if unit["status"] != "ok":
                print(f"{name:<20} {instances[name]:>5} FAIL {unit['status']}")
                status = 1
                continue
            if unit["wns"] < 0.0:
                status = 1
            print(f"{name:<20} {instances[name]:>5} {unit['cells']:>9} {unit['macros']:>6} "
                  f"{unit['area']:>10.1f} {unit['flops']:>7} {unit['wns']:>8.1f} {unit['tns']:>11.1f} "
                  f"{'-' if unit['seconds'] is None else unit['seconds']:>7}")
            for key in totals:
                totals[key] += instances[name] * unit[key]
        failed = [name for name in order if units[name]["status"] != "ok"]
        label = "partial total" if failed else "total"
        print(f"{build + ' ' + label:<26} {totals['cells']:>9} {totals['macros']:>6} "
              f"{totals['area']:>10.1f} {totals['flops']:>7}")
        if failed:
            print("The partial total lacks " + ", ".join(failed) + " and every unit they hold.")

        # Add up each holding unit with the units below it
        def whole(name):
            unit = units[name]
            if unit["status"] != "ok":
                return None
            sums = {key: unit[key] for key in totals}
            for child, count in unit["children"].items():
                part = whole(child)
                if part is None:
                    return None
                for key in totals:
                    sums[key] += count * part[key]
            return sums

        for name in order:
            if units[name].get("children"):
                sums = whole(name)
                if sums is None:
                    print(f"{name} with the units it holds: not known, a held unit did not finish")
                else:
                    print(f"{name} with the units it holds: {sums['cells']} cells, {sums['macros']} macros, "
                          f"{sums['area']:.1f} um2, {sums['flops']} flops")

        print("Worst setup paths (slack ps, start, end)")
        for name in order:
            for slack, start, end in units[name].get("paths", [])[:3]:
                print(f"  {name:<20} {float(slack):>8.1f} {start} -> {end}")
        print()
    return status


def pnr_table(result_files):
    status = 0
    header = ["unit"] + PNR_KEYS + ["verdict"]
    print(" ".join(f"{key:>12}" for key in header))
    for result_file in result_files:
        try:
            line = open(result_file).read().split()
        except OSError:
            print(f"{result_file}: no result, layout did not finish")
            status = 1
            continue
        fields = dict(item.split("=", 1) for item in line[1:])

        # Add the flow's wall time and peak memory, written beside its log
        work = os.path.join(os.path.dirname(result_file), *[".."] * 4)
        try:
            usage = open(os.path.join(work, fields.get("unit", "") + ".time")).read().split()
            fields.update(item.split("=", 1) for item in usage if "=" in item)
        except OSError:
            pass
        missing = [key for key in PNR_KEYS if fields.get(key, "") == ""]
        failing = [
            key for key in PNR_KEYS
            if key.startswith(("wns", "tns")) and key not in missing and float(fields[key]) < 0.0
        ]
        failing += [key for key in ("unrouted", "drc") if key not in missing and int(fields[key]) > 0]
        verdict = "PASS"
        if missing:
            verdict = "MISSING " + ",".join(missing)
        elif failing:
            verdict = "FAIL " + ",".join(failing)
        if verdict != "PASS":
            status = 1
        row = [fields.get("unit", result_file)] + [fields.get(key, "-") for key in PNR_KEYS]
        print(" ".join(f"{value:>12}" for value in row) + f" {verdict}")
    return status


if __name__ == "__main__":
    if sys.argv[1] == "shapes":
        sys.exit(list_shapes(sys.argv[2], sys.argv[3:]))
    if sys.argv[1] == "netlist":
        sys.exit(boundary_netlist(sys.argv[2], sys.argv[3]))
    if sys.argv[1] == "held":
        sys.exit(held_units(sys.argv[2]))
    if sys.argv[1] == "boundary":
        sys.exit(boundary_table(sys.argv[2], sys.argv[3], sys.argv[4:]))
    if sys.argv[1] == "synth":
        sys.exit(synth_table(sys.argv[2], sys.argv[3], sys.argv[4:]))
    sys.exit(pnr_table(sys.argv[2:]))
