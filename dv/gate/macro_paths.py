#!/usr/bin/env python3
import re
import sys

MACRO = re.compile(r"^RM_IHPSG13_1P_\w+$")
TILE = re.compile(r"g_row\[(\d+)\]\.g_col\[(\d+)\]")
COLS = 4
MEMORY = "i_SRAM_1P_behavioral_bm_bist.memory"


def parse(path):
    modules = {}
    current = None
    instance = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
    with open(path) as netlist:
        for line in netlist:
            line = line.rstrip("\n")
            if line.startswith("module "):
                current = line.split()[1].split("(")[0]
                modules[current] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                match = instance.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                    modules[current].append((match.group(1), match.group(2)))
    return modules


def walk(modules, module, prefix, found):
    for cell, name in modules.get(module, []):
        path = prefix + [name]
        if MACRO.match(cell.lstrip("\\")):
            found.append(path)
        elif cell in modules:
            walk(modules, cell, path, found)


def segment(name):
    return name + " " if name.startswith("\\") else name


def main():
    netlist, top = sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else "rp_encoder_top"
    modules = parse(netlist)
    if top not in modules:
        sys.exit(f"macro_paths: no module {top} in {netlist}")
    found = []
    walk(modules, top, [], found)

    lines = []
    others = []
    seen = set()
    for path in found:
        text = ".".join(path)
        tile = TILE.search(text)
        # Macros outside the array (the raw-frame store) are written before they are read.
        if not tile:
            others.append(text)
            continue
        kind = "sched" if "u_sched_ram" in text else "wgt" if "u_wgt_ram" in text else None
        if not kind:
            sys.exit(f"macro_paths: cannot place macro {text}")
        index = int(tile.group(1)) * COLS + int(tile.group(2))
        seen.add((index, kind))
        hier = ".".join(segment(name) for name in ["dut"] + path)
        lines.append(f"      {hier}.{MEMORY}[step] = {kind}_image[{index}][step];")
    if len(seen) != 32 or len(lines) != 32:
        sys.exit(f"macro_paths: found {len(lines)} tile macros, expected 32")

    for text in others:
        print(f"  // not loaded: {text}")
    print(f"macro_paths: {len(lines)} tile macros, {len(others)} others not loaded", file=sys.stderr)
    print("  task automatic load_memories();")
    print("    for (int step = 0; step < STEPS; step++) begin")
    print("\n".join(sorted(lines)))
    print("    end")
    print("  endtask")


if __name__ == "__main__":
    main()
