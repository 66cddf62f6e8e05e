#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

from unit_sources import SourceError, source_hash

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


def run_source(build, unit):
    # A result counts for this tree only if the unit was laid out from the sources it has now.
    path = build / f"{unit}.source"
    fields = {}
    for line in read(path):
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    if not fields.get("hash") or not fields.get("commit"):
        raise ReportError(f"{path} lacks the hash or the commit of the run")
    try:
        current = source_hash(unit)
    except SourceError as error:
        raise ReportError(str(error)) from error
    if fields["hash"] != current:
        raise ReportError(f"laid out from other sources (run on {fields['commit']}), lay it out again")
    return fields["commit"]


def unit_result(build, unit):
    base = Path("ihp-sg13g2") / unit / "base"
    logs = build / unit / "logs" / base
    result = {"unit": unit, "commit": run_source(build, unit)}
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
    result["outputs"] = output_arrivals(found, path)
    result["port paths"] = port_paths(found, path)
    return result


def counted(found, name, count_label, pattern, path):
    if name not in found:
        raise ReportError(f"{path} lacks section '{name}'")
    lines = [line.strip() for line in found[name] if line.strip()]
    match = re.match(rf"^{count_label} (\d+)$", lines[0]) if lines else None
    if not match:
        raise ReportError(f"{path}: section '{name}' lacks its count")
    rows = []
    for line in lines[1:]:
        row = re.match(pattern, line)
        if not row:
            raise ReportError(f"{path}: cannot parse '{line}'")
        rows.append(row.groups())
    if len(rows) != int(match.group(1)):
        raise ReportError(f"{path}: section '{name}' lists {len(rows)} rows, {match.group(1)} counted")
    return rows


def output_arrivals(found, path):
    rows = counted(found, "output arrival", "outputs", r"^(\S+) arrival (-?\d+\.\d+) required (-?\d+\.\d+)$", path)
    if not rows:
        raise ReportError(f"{path} lists no output arrival")
    return [(bus, float(arrival), float(required)) for bus, arrival, required in rows]


def port_paths(found, path):
    rows = counted(found, "port paths", "port paths",
                   r"^(\S+) -> (\S+) delay (-?\d+\.\d+) slack (-?\d+\.\d+) cycles (\d+)$", path)
    return [(start, end, float(delay), float(slack), int(cycles)) for start, end, delay, slack, cycles in rows]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True, help="directory holding one flow run per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "area um2", "util %", "setup slow", "setup fast", "hold slow", "hold fast", "DRC", "unrouted",
              "output", "limit", "run on", "output bus")
    print("{:<16} {:>10} {:>7} {:>11} {:>11} {:>10} {:>10} {:>5} {:>9} {:>7} {:>6} {:>9}  {}".format(*header))
    failed = []
    notes = []
    for unit in args.units:
        try:
            r = unit_result(args.build, unit)
        except ReportError as error:
            print(f"{unit:<16} no result: {error}")
            failed.append(unit)
            continue
        bus, arrival, limit = min(r["outputs"], key=lambda output: output[2] - output[1])
        print(f"{unit:<16} {r['area']:>10.0f} {r['utilization']:>7.1f} {r['setup slow']:>11.3f} "
              f"{r['setup fast']:>11.3f} {r['hold slow']:>10.3f} {r['hold fast']:>10.3f} {r['drc']:>5} "
              f"{r['unrouted']:>9} {arrival:>7.3f} {limit:>6.3f} {r['commit']:>9}  {bus}")
        late = [f"{unit}: {bus} arrives at {arrival:.3f} ns, limit {limit:.3f} ns"
                for bus, arrival, limit in r["outputs"] if arrival > limit]
        single = any(cycles == 1 for *_, cycles in r["port paths"])
        notes += late
        for start, end, delay, path_slack, cycles in r["port paths"]:
            kind = "one cycle" if cycles == 1 else f"{cycles} cycles in the SDC"
            notes.append(f"{unit}: {start} -> {end} {delay:.3f} ns, slack {path_slack:.3f} ns, {kind}")
        slacks = [r[f"{check} {corner}"] for check in ("setup", "hold") for corner in CORNERS]
        if min(slacks) < 0 or r["drc"] > 0 or r["unrouted"] > 0 or late or single:
            failed.append(unit)

    if notes:
        print("\n" + "\n".join(notes))
    if failed:
        print("pnr: FAIL " + " ".join(failed))
        return 1
    print("pnr: every unit routed from the sources of this tree and met timing, with no late output and no "
          "port-to-port path in one cycle")
    return 0


if __name__ == "__main__":
    sys.exit(main())
