#!/usr/bin/env python3
"""Line, branch and cover-point figures of one variant from Verilator's merged coverage."""
import argparse
import os
import re
import sys

INFO_KEYS = ("TN", "SF", "DA", "BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH")
POINT_RE = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")


def fail(message):
    print("coverage: %s" % message)
    sys.exit(1)


def read_lists(paths):
    files = []
    for path in paths:
        if not os.path.isfile(path):
            fail("file list %s missing" % path)
        with open(path) as f:
            files += [line.strip() for line in f if line.strip() and not line.startswith("#")]
    return files


def read_info(path):
    """Per source file: line -> count, and (line, index) -> count for branches."""
    if not os.path.isfile(path):
        fail("report %s missing" % path)
    records = {}
    current = None
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if line == "end_of_record":
                current = None
                continue
            key, sep, value = line.partition(":")
            if not sep or key not in INFO_KEYS:
                fail("%s:%d does not parse: %s" % (path, number, line))
            if key == "SF":
                current = records.setdefault(os.path.relpath(value), {"lines": {}, "branches": {}, "per_line": {}})
            elif key == "DA":
                fields = value.split(",")
                if current is None or len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                    fail("%s:%d does not parse: %s" % (path, number, line))
                lineno = int(fields[0])
                current["lines"][lineno] = current["lines"].get(lineno, 0) + int(fields[1])
            elif key == "BRDA":
                fields = value.split(",")
                if current is None or len(fields) != 4 or not fields[0].isdigit():
                    fail("%s:%d does not parse: %s" % (path, number, line))
                lineno = int(fields[0])
                taken = 0 if fields[3] == "-" else int(fields[3]) if fields[3].isdigit() else None
                if taken is None:
                    fail("%s:%d does not parse: %s" % (path, number, line))
                index = current["per_line"].get(lineno, 0)
                current["per_line"][lineno] = index + 1
                current["branches"][(lineno, index)] = taken
    return records


def read_user_points(path):
    """Cover property name -> count, from the merged database."""
    if not os.path.isfile(path):
        fail("database %s missing" % path)
    points = {}
    with open(path, encoding="latin-1") as f:
        for number, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT_RE.match(line)
            if not match:
                fail("%s:%d does not parse" % (path, number))
            fields = {}
            for item in match.group("key").split("\x01")[1:]:
                name, sep, value = item.partition("\x02")
                if not sep:
                    fail("%s:%d does not parse" % (path, number))
                fields[name] = value
            if fields.get("t") != "user":
                continue
            name = fields.get("o", "")
            points[name] = points.get(name, 0) + int(match.group("count"))
    return points


def read_exclusions(path):
    if not os.path.isfile(path):
        fail("exclusion list %s missing" % path)
    rules = []
    with open(path) as f:
        for number, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 4 or fields[0] not in ("section", "function", "line") or not fields[3].strip():
                fail("%s:%d does not parse (kind, file, text, reason)" % (path, number))
            rules.append(tuple(fields[:3]))
    return rules


def excluded_lines(source, rules):
    with open(source) as f:
        text = [line.strip() for line in f]
    lines = set()
    for kind, pattern, match in rules:
        if pattern != "*" and pattern != source:
            continue
        if kind == "line":
            lines |= {i + 1 for i, t in enumerate(text) if t == match}
        elif kind == "function":
            inside = False
            for i, t in enumerate(text):
                if t == match:
                    inside = True
                if inside:
                    lines.add(i + 1)
                if inside and t.startswith("endfunction"):
                    inside = False
        else:
            inside = False
            for i, t in enumerate(text):
                if t == match:
                    inside = True
                elif t.startswith("endmodule") or t.startswith("endpackage"):
                    inside = False
                if inside:
                    lines.add(i + 1)
    return lines


def read_plan(path, bench):
    """Cover point names of one testbench from the plan's cover-point table."""
    if not os.path.isfile(path):
        fail("plan %s missing" % path)
    names = []
    with open(path) as f:
        rows = f.read().split("\n   * - ")
    for row in rows[1:]:
        cells = [c.strip() for c in row.split("\n     - ")]
        if len(cells) >= 2 and re.fullmatch(r"``cp_\w+``", cells[0]) and "``%s``" % bench in cells[1].split(", "):
            names.append(cells[0].strip("`"))
    if not names:
        fail("no cover point for %s in %s" % (bench, path))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", required=True)
    parser.add_argument("--bench", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    sources = ["rtl/pkg/rp_pkg.sv", "rtl/pkg/rp_sched_pkg.sv", "rtl/pkg/rp_reg_pkg.sv"] + read_lists(args.lists)
    records = read_info(args.info)
    points = read_user_points(args.dat)
    rules = read_exclusions(args.exclusions)
    plan = read_plan(args.plan, args.bench)

    # LINES AND BRANCHES
    total = [0, 0, 0, 0]
    print("%-34s %17s %17s" % ("file (%s)" % args.variant, "lines", "branches"))
    for source in sources:
        if not os.path.isfile(source):
            fail("source %s missing" % source)
        skip = excluded_lines(source, rules)
        # A file of continuous assignments alone has no coverage points.
        record = records.get(source, {"lines": {}, "branches": {}})
        if not record["lines"]:
            print("%-34s no coverage points" % source)
            continue
        lines = {n: c for n, c in record["lines"].items() if n not in skip}
        branches = {k: c for k, c in record["branches"].items() if k[0] not in skip}
        figures = [sum(1 for c in lines.values() if c > 0), len(lines),
                   sum(1 for c in branches.values() if c > 0), len(branches)]
        total = [a + b for a, b in zip(total, figures)]
        if figures[1] or figures[3]:
            print("%-34s %7d/%-5d %3.0f%% %7d/%-5d %3.0f%%" % (
                source, figures[0], figures[1], 100.0 * figures[0] / max(figures[1], 1),
                figures[2], figures[3], 100.0 * figures[2] / max(figures[3], 1)))
    line_pct = 100.0 * total[0] / max(total[1], 1)
    branch_pct = 100.0 * total[2] / max(total[3], 1)

    # COVER POINTS
    missed = 0
    for name in plan:
        if name not in points:
            print("cover %-32s missing from the database" % name)
            missed += 1
        elif points[name] == 0:
            print("cover %-32s missed" % name)
            missed += 1
        else:
            print("cover %-32s hit %d" % (name, points[name]))

    print("%s: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%), cover points %d of %d hit, target %.0f%%"
          % (args.variant, total[0], total[1], line_pct, total[2], total[3], branch_pct, len(plan) - missed,
             len(plan), args.target))
    ok = line_pct >= args.target and branch_pct >= args.target and missed == 0
    # A missed target exits with 2, apart from the 1 of a report that cannot be read.
    sys.exit(0 if ok else 2)


if __name__ == "__main__":
    main()
