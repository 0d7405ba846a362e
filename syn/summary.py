#!/usr/bin/env python3
"""Print the synthesis and layout result tables."""

import json
import re
import sys

PNR_KEYS = ["cells", "macros", "area"] + [
    f"{kind}_{check}_{corner}"
    for corner in ("WC", "BC")
    for check in ("setup", "hold")
    for kind in ("wns", "tns")
] + ["unrouted", "drc"]


def unit_name(cell_type):
    """Return the unit a cell type was elaborated from, if any."""
    match = re.search(r"(bal_[a-z0-9_]+)", cell_type)
    return match.group(1) if match else None


def module_totals(modules, name, units, cache):
    """Return (cells, macros, area) of a module and everything below it.

    Yosys reports a module's area including its submodules, but without
    the blackboxed units, whose totals come from their own runs.
    """
    if name in cache:
        return cache[name]
    module = modules[name]
    cells = 0
    macros = 0
    area = module.get("area", 0.0)
    for cell_type, count in module["num_cells_by_type"].items():
        key = "\\" + cell_type if "\\" + cell_type in modules else cell_type
        if key in modules:
            sub_cells, sub_macros, sub_area = module_totals(modules, key, units, cache)
            sub_area -= modules[key].get("area", 0.0)
        elif unit_name(cell_type) in units:
            sub_cells, sub_macros, sub_area = units[unit_name(cell_type)]
        elif cell_type.startswith("fake"):
            macros += count
            continue
        else:
            cells += count
            continue
        cells += count * sub_cells
        macros += count * sub_macros
        area += count * sub_area
    cache[name] = (cells, macros, area)
    return cache[name]


def synth_table(work, tops):
    units = {}
    print(f"{'unit':<32} {'instances':>9} {'cells':>10} {'macros':>7} {'area um2':>12}")
    for top in tops:
        modules = json.load(open(f"{work}/{top}/stat.json"))["modules"]
        cache = {}
        top_key = "\\" + top

        # Add up the units below this top, blackboxed ones included
        rows = {}
        for cell_type, count in modules[top_key]["num_cells_by_type"].items():
            key = "\\" + cell_type if "\\" + cell_type in modules else cell_type
            if key in modules:
                totals = module_totals(modules, key, units, cache)
            elif unit_name(cell_type) in units:
                totals = units[unit_name(cell_type)]
            else:
                continue
            row = rows.setdefault(unit_name(cell_type), [0, 0, 0, 0.0])
            row[0] += count
            for index in range(3):
                row[index + 1] += count * totals[index]
        for name, (count, cells, macros, area) in sorted(rows.items()):
            print(f"{'  ' + name:<32} {count:>9} {cells:>10} {macros:>7} {area:>12.1f}")

        units[top] = module_totals(modules, top_key, units, cache)
        cells, macros, area = units[top]
        print(f"{top + ' total':<32} {1:>9} {cells:>10} {macros:>7} {area:>12.1f}")
    return 0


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
    if sys.argv[1] == "synth":
        sys.exit(synth_table(sys.argv[2], sys.argv[3:]))
    sys.exit(pnr_table(sys.argv[2:]))
