#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)\s*$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


def sections(lines, path):
    found = {}
    name = None
    for line in lines:
        if line.startswith("SECTION "):
            name = line[len("SECTION "):].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    if not found:
        raise ReportError(f"{path} has no sections")
    return found


def routed_area(logs):
    path = logs / "5_2_route.log"
    found = None
    for line in read(path):
        if line.startswith("Design area"):
            match = re.match(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$", line.strip())
            if not match:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            found = float(match.group(1)), float(match.group(2))
    if found is None:
        raise ReportError(f"{path} lacks the design area after detailed route")
    return found


def route_violations(logs):
    path = logs / "5_2_route.log"
    counts = []
    for line in read(path):
        if "Number of violations" in line:
            match = re.search(r"Number of violations = (\d+)\.?\s*$", line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line.strip()}'")
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{path} reports no violation count")
    return counts[-1]


def slack(found, name, path):
    if name not in found:
        raise ReportError(f"{path} lacks section '{name}'")
    values = []
    for line in found[name]:
        match = SLACK.match(line)
        if match:
            values.append(float(match.group(1)))
        elif "slack" in line:
            raise ReportError(f"{path}: cannot parse '{line.strip()}'")
    if len(values) != 1:
        raise ReportError(f"{path}: section '{name}' holds {len(values)} paths, expected 1")
    return values[0]


def unit_result(build, unit):
    base = Path("ihp-sg13g2") / unit / "base"
    logs = build / unit / "logs" / base
    result = {"unit": unit}
    result["area"], result["utilization"] = routed_area(logs)
    result["drc"] = route_violations(logs)

    path = logs / "unit_report.log"
    found = sections(read(path), path)
    for corner in CORNERS:
        result[f"setup {corner}"] = slack(found, f"setup {corner}", path)
        result[f"hold {corner}"] = slack(found, f"hold {corner}", path)
    routing = [line for line in found.get("routing", []) if line.strip()]
    match = re.match(r"^unrouted nets (\d+)$", routing[0].strip()) if routing else None
    if not match:
        raise ReportError(f"{path} lacks the unrouted net count")
    result["unrouted"] = int(match.group(1))
    result["port paths"] = port_paths(found, path)
    return result


def port_paths(found, path):
    lines = [line.strip() for line in found.get("port paths", []) if line.strip()]
    match = re.match(r"^port paths (\d+)$", lines[0]) if lines else None
    if not match:
        raise ReportError(f"{path} lacks the port-to-port path count")
    pairs = []
    for line in lines[1:]:
        pair = re.match(r"^(\S+) -> (\S+) (-?\d+\.\d+)$", line)
        if not pair:
            raise ReportError(f"{path}: cannot parse '{line}'")
        pairs.append((pair.group(1), pair.group(2), float(pair.group(3))))
    if len(pairs) != int(match.group(1)):
        raise ReportError(f"{path}: {len(pairs)} port-to-port paths listed, {match.group(1)} counted")
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True, help="directory holding one flow run per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "area um2", "util %", "setup slow", "setup fast", "hold slow", "hold fast", "DRC", "unrouted")
    print("{:<16} {:>10} {:>7} {:>11} {:>11} {:>10} {:>10} {:>5} {:>9}".format(*header))
    failed = []
    port_lines = []
    for unit in args.units:
        try:
            r = unit_result(args.build, unit)
        except ReportError as error:
            print(f"{unit:<16} no result: {error}")
            failed.append(unit)
            continue
        print(f"{unit:<16} {r['area']:>10.0f} {r['utilization']:>7.1f} {r['setup slow']:>11.3f} "
              f"{r['setup fast']:>11.3f} {r['hold slow']:>10.3f} {r['hold fast']:>10.3f} {r['drc']:>5} {r['unrouted']:>9}")
        for start, end, path_slack in r["port paths"]:
            port_lines.append(f"{unit:<16} {start} -> {end} {path_slack:.3f}")
        slacks = [r[f"{check} {corner}"] for check in ("setup", "hold") for corner in CORNERS]
        if min(slacks) < 0 or r["drc"] > 0 or r["unrouted"] > 0:
            failed.append(unit)

    if port_lines:
        print("\nport-to-port paths (worst setup slack in ns)")
        print("\n".join(port_lines))

    if failed:
        print("pnr: FAIL " + " ".join(failed))
        return 1
    print("pnr: every unit routed and met timing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
