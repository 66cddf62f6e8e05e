#!/usr/bin/env python3
"""Standard-cell area and flop count per unit of a synthesized netlist, and the TMR copy check."""
import argparse
import json
import re
import sys


def fail(message):
    print(f"synth report: {message}")
    sys.exit(1)


def read_liberty(path, cells):
    """Area of every cell of a liberty file, and whether it holds state."""
    name = None
    depth = 0
    cell_depth = None
    with open(path) as lib:
        for line in lib:
            match = re.match(r'\s*cell\s*\(\s*"?([\w$]+)"?\s*\)', line)
            if match and cell_depth is None:
                name = match.group(1)
                cell_depth = depth
                cells[name] = {"area": None, "seq": False}
            elif name is not None:
                area = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
                if area and cells[name]["area"] is None:
                    cells[name]["area"] = float(area.group(1))
                if re.match(r"\s*(ff|latch|ff_bank|latch_bank)\s*\(", line):
                    cells[name]["seq"] = True
            depth += line.count("{") - line.count("}")
            if cell_depth is not None and depth <= cell_depth:
                if cells[name]["area"] is None:
                    fail(f"cell {name} in {path} has no area")
                name = None
                cell_depth = None


def base_name(module):
    return module.lstrip("\\").split("$")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--scopes", required=True, help="comma-separated scopes of units.list that must be present")
    parser.add_argument("--macros", type=int, required=True, help="SRAM macros the design must hold")
    parser.add_argument("--macro-prefix", default="RM_IHPSG13_")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    cells = {}
    for lib in args.libs:
        read_liberty(lib, cells)

    units = []
    unit_of = {}
    required = []
    scopes = args.scopes.split(",")
    with open(args.units) as table:
        for number, line in enumerate(table, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            fields = line.split(None, 2)
            if len(fields) != 3:
                fail(f"{args.units} line {number} is not 'module scope unit'")
            unit_of[fields[0]] = fields[2]
            if fields[1] in scopes:
                required.append(fields[0])
            if fields[2] not in units:
                units.append(fields[2])

    with open(args.json) as netlist:
        modules = json.load(netlist)["modules"]
    # Library cells read with -lib come back as blackbox modules and are counted as cells.
    by_name = {
        name.lstrip("\\"): body
        for name, body in modules.items()
        if not int(body.get("attributes", {}).get("blackbox", "0"), 2)
    }
    top = args.top
    if top not in by_name:
        fail(f"top module {top} not in the netlist")

    # A unit that synthesis flattened away would silently move its area into other logic.
    present = {base_name(name) for name in by_name}
    missing = [module for module in required if module not in present]
    if missing:
        fail(f"no module {', '.join(missing)} in the netlist hierarchy")

    # HIERARCHICAL TOTALS
    totals = {}

    def total(module):
        if module in totals:
            return totals[module]
        result = {"area": 0.0, "flops": 0, "macros": 0, "macro_area": 0.0}
        for cell_name, cell in by_name[module]["cells"].items():
            kind = cell["type"].lstrip("\\")
            if kind in by_name:
                child = total(kind)
                for key in result:
                    result[key] += child[key]
            elif kind in cells:
                if kind.startswith(args.macro_prefix):
                    result["macros"] += 1
                    result["macro_area"] += cells[kind]["area"]
                else:
                    result["area"] += cells[kind]["area"]
                    result["flops"] += int(cells[kind]["seq"])
            else:
                fail(f"cell {cell_name} of {module} has unknown type {kind}")
        totals[module] = result
        return result

    # UNITS
    sums = {unit: {"instances": 0, "area": 0.0, "flops": 0} for unit in units}

    def walk(module):
        for cell in by_name[module]["cells"].values():
            kind = cell["type"].lstrip("\\")
            if kind not in by_name:
                continue
            unit = unit_of.get(base_name(kind))
            if unit is not None:
                sums[unit]["instances"] += 1
                sums[unit]["area"] += total(kind)["area"]
                sums[unit]["flops"] += total(kind)["flops"]
            else:
                walk(kind)

    design = total(top)
    walk(top)

    print(f"Standard cells of {top}, typical library areas")
    print(f"  {'unit':<24} {'instances':>9} {'um2 each':>10} {'mm2 total':>10} {'flops':>7}")
    listed_area = 0.0
    listed_flops = 0
    for unit in units:
        entry = sums[unit]
        if entry["instances"] == 0:
            print(f"  {unit:<24} {'not in this design':>38}")
            continue
        each = entry["area"] / entry["instances"]
        print(f"  {unit:<24} {entry['instances']:>9} {each:>10.0f} "
              f"{entry['area'] / 1e6:>10.4f} {entry['flops']:>7}")
        listed_area += entry["area"]
        listed_flops += entry["flops"]
    rest_area = design["area"] - listed_area
    rest_flops = design["flops"] - listed_flops
    print(f"  {'other logic':<24} {'':>9} {'':>10} {rest_area / 1e6:>10.4f} {rest_flops:>7}")
    print(f"  {'standard cells':<24} {'':>9} {'':>10} {design['area'] / 1e6:>10.4f} "
          f"{design['flops']:>7}")
    print(f"SRAM macros: {design['macros']}, {design['macro_area'] / 1e6:.4f} mm2")
    if design["macros"] != args.macros:
        fail(f"{design['macros']} SRAM macros, expected {args.macros}")

    # TMR COPIES
    # Every rp_tmr_reg must keep the same number of flops in each of its three copies.
    registers = 0
    per_copy = [0, 0, 0]
    empty = 0
    bad = []

    def tmr_walk(module, path):
        nonlocal registers, empty
        for cell_name, cell in by_name[module]["cells"].items():
            kind = cell["type"].lstrip("\\")
            if kind not in by_name:
                continue
            if base_name(kind) == "rp_tmr_reg":
                counts = [0, 0, 0]
                for flop_name, flop in by_name[kind]["cells"].items():
                    flop_kind = flop["type"].lstrip("\\")
                    match = re.search(r"copy([012])_r", flop_name)
                    if match and flop_kind in cells and cells[flop_kind]["seq"]:
                        counts[int(match.group(1))] += 1
                registers += 1
                if counts[0] == 0 and counts[1] == 0 and counts[2] == 0:
                    empty += 1
                if len(set(counts)) != 1:
                    bad.append(f"{path}{cell_name.lstrip(chr(92))} {counts}")
                for copy in range(3):
                    per_copy[copy] += counts[copy]
            else:
                tmr_walk(kind, f"{path}{cell_name.lstrip(chr(92))}/")

    tmr_walk(top, "")
    print(f"TMR registers: {registers}, flops per copy {per_copy[0]} {per_copy[1]} {per_copy[2]}, "
          f"{empty} left with no flop")
    if registers == 0:
        fail("no rp_tmr_reg instance found")
    for line in bad:
        print(f"  unequal copies: {line}")
    if bad:
        fail(f"{len(bad)} triplicated registers lost a copy")


if __name__ == "__main__":
    main()
