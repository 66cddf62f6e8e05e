#!/usr/bin/env python3
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases
import rp_map
import rp_net

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
SPEC = os.path.join(ROOT, "doc", "interface.rst")

NAME = re.compile(r"``([A-Z][A-Z0-9_]*)``")
ADDRESS = re.compile(r"``0x([0-9A-Fa-f]{4})``")

# Mapper setting lines and the register each writes. Lines that write a memory word or a table
# word are listed apart, because the spec names those by memory, not by address.
MAPPER_REGISTERS = {"ii": "II", "egress_periods": "EGRESS_PERIODS", "egress_step": "EGRESS_STEP",
                    "prologue": "PROLOGUE", "kernel_id": "KERNEL_ID", "source_id": "SOURCE_ID",
                    "latent_signed": "CTRL", "signature": "SIGNATURE"}
MAPPER_MEMORIES = {"sched": "schedule word", "wgt": "weight word", "gain": "gain and mask table"}


class SpecError(Exception):
    pass


# SPEC TABLES

def section(text, title):
    """Body of the section headed TITLE, up to the next heading of any level."""
    lines = text.splitlines()
    for index in range(len(lines) - 1):
        underline = lines[index + 1]
        if lines[index].strip() == title and underline and set(underline) <= set("=-^~") and \
                len(underline) >= len(title):
            body = []
            for line, below in zip(lines[index + 2:], lines[index + 3:] + [""]):
                if line.strip() and below and set(below) <= set("=-^~") and len(below) >= len(line.strip()):
                    break
                body.append(line)
            return body
    raise SpecError(f"no section {title!r} in {SPEC}")


def list_tables(body, where):
    """Rows of every list-table in BODY, each row a list of cell texts."""
    tables = []
    index = 0
    while index < len(body):
        if body[index].strip() != ".. list-table::":
            index += 1
            continue
        index += 1
        rows = []
        while index < len(body) and (body[index].startswith("   ") or not body[index].strip()):
            line = body[index]
            index += 1
            if not line.strip() or line.strip().startswith(":"):
                continue
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped == "* -":
                rows.append([""])
            elif stripped.startswith("- ") or stripped == "-":
                if not rows:
                    raise SpecError(f"{where}: cell before the first row: {line!r}")
                rows[-1].append(stripped[2:])
            elif rows and line.startswith("       "):
                rows[-1][-1] += " " + stripped
            else:
                raise SpecError(f"{where}: line not understood in a list-table: {line!r}")
        tables.append(rows)
    return tables


def addresses_of(cell, where):
    """Addresses named in one address cell: single addresses and ranges with 'to'."""
    found = set()
    rest = cell
    for match in re.finditer(r"``0x([0-9A-Fa-f]{4})``\s+to\s+``0x([0-9A-Fa-f]{4})``", cell):
        first, last = int(match.group(1), 16), int(match.group(2), 16)
        if last < first:
            raise SpecError(f"{where}: range {match.group(0)} runs backwards")
        found.update(range(first, last + 1))
        rest = rest.replace(match.group(0), "")
    for match in ADDRESS.finditer(rest):
        found.add(int(match.group(1), 16))
        rest = rest.replace(match.group(0), "", 1)
    if rest.replace(",", "").strip():
        raise SpecError(f"{where}: address cell not understood: {cell!r}")
    if not found:
        raise SpecError(f"{where}: no address in {cell!r}")
    return found


def banked_table(text):
    """Rows of the banked settings table: (names, addresses, trigger variant only)."""
    tables = list_tables(section(text, "Banked settings"), "Banked settings")
    if not tables:
        raise SpecError("Banked settings: no list-table")
    rows = tables[0]
    if rows[0] != ["Setting", "Address"]:
        raise SpecError(f"Banked settings: header {rows[0]}, expected Setting and Address")
    result = []
    for row in rows[1:]:
        if len(row) != 2:
            raise SpecError(f"Banked settings: row with {len(row)} cells: {row}")
        names = NAME.findall(row[0])
        field = re.match(r"``([A-Z_]+)`` bit \d+ \(``([A-Z_]+)``\)$", row[0].strip())
        if field:
            names = [field.group(1)]
        trigger = "(trigger variant)" in row[0]
        leftover = NAME.sub("", row[0]).replace("(trigger variant)", "")
        leftover = re.sub(r"\bbit \d+\b", "", leftover).replace("(", "").replace(")", "").replace(",", "")
        if not names or leftover.strip():
            raise SpecError(f"Banked settings: setting cell not understood: {row[0]!r}")
        result.append((names, addresses_of(row[1], "Banked settings"), trigger))
    return result


def register_tables(text):
    """Name -> (addresses, banked) from the register tables of the spec."""
    registers = {}
    for title in ("Registers", "Memory access", "Swap registers", "Trigger registers"):
        for rows in list_tables(section(text, title), title):
            if not rows or rows[0][:2] != ["Address", "Name"]:
                continue
            for row in rows[1:]:
                if len(row) != 5:
                    raise SpecError(f"{title}: row with {len(row)} cells: {row}")
                names = NAME.findall(row[1])
                if len(names) != 1:
                    if row[1].strip() == "counters":
                        continue
                    raise SpecError(f"{title}: name cell not understood: {row[1]!r}")
                banked = "Banked." in row[4] or "(banked)" in row[4]
                registers[names[0]] = (addresses_of(row[0], title), banked, title)
    if not registers:
        raise SpecError("no register table found")
    return registers


def single_copy(text):
    """Names the banked settings section gives one copy, from its sentence on them."""
    body = " ".join(" ".join(section(text, "Banked settings")).split())
    item = r"(?:``[A-Z_]+``|the [a-z ]+? table|the control registers)"
    match = re.search(rf"({item}(?:(?:,\s*and\s+|,\s*|\s+and\s+){item})*)\s+have one copy", body)
    if not match:
        raise SpecError("Banked settings: no sentence naming the settings with one copy")
    return match.group(1)


# MAPPER OUTPUT

def mapper_bank_text():
    """format_bank of a real change, local64_late to dense64 at II 32, into bank 1."""
    late_net = rp_net.read(os.path.join(gen_cases.CASES, "local64_late.net"))
    dense_net = rp_net.read(os.path.join(gen_cases.CASES, "dense64.net"))
    late = rp_map.map_network(late_net, 32, 32)
    dense = rp_map.map_network(dense_net, 32)
    prologue = rp_map.network_change(late, dense)
    return rp_map.format_bank(prologue, dense, dense_net, 1, "dense64.net"), prologue, dense


def mapper_settings(text, bank):
    """Registers, links and memories written by the lines of a bank image; any other line fails."""
    registers = {}
    memories = set()
    links = set()
    errors = []
    low, high = bank * rp_map.BANK_WORDS, (bank + 1) * rp_map.BANK_WORDS
    for number, line in enumerate(text.splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        key = fields[0]
        # The bank line names the bank the image is for, not a register written
        if fields[:2] == ["reg", "bank"] and len(fields) == 3 and fields[2].isdigit():
            if int(fields[2]) != bank:
                errors.append(f"line {number}: image for bank {fields[2]}, expected {bank}")
        elif key == "reg" and len(fields) == 3 and fields[2].isdigit():
            if fields[1] not in MAPPER_REGISTERS:
                errors.append(f"line {number}: register {fields[1]!r} has no address in the check")
                continue
            registers.setdefault(MAPPER_REGISTERS[fields[1]], set()).add(f"reg {fields[1]}")
        elif key == "link" and len(fields) == 4 and all(f.isdigit() for f in fields[1:]):
            if int(fields[1]) >= rp_map.LINKS:
                errors.append(f"line {number}: link {fields[1]} does not exist")
            registers.setdefault("LINK_CFG", set()).add("link")
            links.add(int(fields[1]))
        elif key == "gain" and len(fields) == 3 and fields[1].isdigit():
            memories.add(MAPPER_MEMORIES[key])
        elif key in ("sched", "wgt") and len(fields) == 4 and fields[1].isdigit() and fields[2].isdigit():
            word = int(fields[2])
            if not low <= word < high:
                errors.append(f"line {number}: {key} word {word} outside bank {bank} ({low} to {high - 1})")
            memories.add(MAPPER_MEMORIES[key])
        else:
            errors.append(f"line {number}: not understood: {line!r}")
    return registers, memories, links, errors


# CHECK

def main():
    failures = []
    try:
        with open(SPEC) as handle:
            text = handle.read()
        banked = banked_table(text)
        registers = register_tables(text)
        one_copy = single_copy(text)
    except (OSError, SpecError) as error:
        print(f"FAIL: {error}")
        return 1

    banked_names = {}
    for names, addresses, trigger in banked:
        for name in names:
            banked_names[name] = (addresses, trigger)
    print(f"banked settings in the spec: {', '.join(sorted(banked_names))}")

    # The banked table against the register tables
    for name, (addresses, _) in sorted(banked_names.items()):
        if name not in registers:
            failures.append(f"{name} is banked but in no register table")
            continue
        listed, _, title = registers[name]
        if not listed <= addresses_of_row(banked, name):
            failures.append(f"{name}: address {sorted(hex(a) for a in listed)} in {title}, "
                            f"not in its banked row")
    for name, (addresses, flagged, title) in sorted(registers.items()):
        if flagged and name not in banked_names:
            failures.append(f"{name} is marked banked in {title} and missing from the banked table")
    trigger_rows = [names for names, _, trigger in banked if trigger]
    for name, (addresses, _, title) in sorted(registers.items()):
        if title == "Trigger registers" and name not in banked_names and \
                all(0x0100 <= a <= 0x0122 for a in addresses):
            failures.append(f"{name} ({title}) lies in the banked range and is not listed")

    # Mapper output against the list
    try:
        bank_text, prologue, kernel = mapper_bank_text()
    except Exception as error:  # a mapper failure is a failure of the check
        print(f"FAIL: the mapper gives no bank image: {error!r}")
        return 1
    written, memories, links, errors = mapper_settings(bank_text, 1)
    failures += errors
    print(f"mapper writes for bank 1: {', '.join(sorted(written))}; links {sorted(links)}; "
          f"memories: {', '.join(sorted(memories))}")
    print(f"one copy in the spec: {one_copy}")

    # A setting with one copy in the spec may come with the image (II, the gain table), because
    # the spec gives the reason; anything else the mapper writes must be banked.
    for name, lines in sorted(written.items()):
        if name in banked_names:
            continue
        if f"``{name}``" in one_copy:
            print(f"note: the mapper writes {name} ({', '.join(sorted(lines))}), which has one copy")
        else:
            failures.append(f"the mapper writes {name} ({', '.join(sorted(lines))}) for a network, and it is "
                            f"not banked in the spec")
    for memory in sorted(memories):
        if memory in ("schedule word", "weight word"):
            continue
        if memory in one_copy:
            print(f"note: the mapper writes the {memory}, which has one copy")
        else:
            failures.append(f"the mapper writes the {memory}, which the spec neither banks nor gives one copy")
    for memory in ("schedule word", "weight word"):
        if memory not in memories:
            failures.append(f"the bank image holds no {memory}")

    # Every banked register comes from the mapper, or is a self-test or trigger setting. The
    # shadow copy may hold the links of another network, so every LINK_CFG must be written.
    selftest = {"SIGNATURE"}
    for names, _, trigger in banked:
        for name in names:
            if trigger or name in selftest:
                continue
            label = "CTRL bit 1 (LATENT_SIGNED)" if name == "CTRL" else name
            if name == "LINK_CFG" and len(links) != rp_map.LINKS:
                missing = sorted(set(range(rp_map.LINKS)) - links)
                failures.append(f"LINK_CFG is banked and the image writes no line for links {missing}, so a shadow "
                                f"copy holding another network keeps its links")
            elif name not in written:
                failures.append(f"{label} is banked in the spec and the mapper writes no line for it")

    if prologue.count != kernel_periods(bank_text):
        failures.append(f"reg prologue in the image differs from the prologue of {prologue.count} periods")

    for failure in failures:
        print(f"FAIL: {failure}")
    print(f"banked_list: {len(failures)} failures")
    return 1 if failures else 0


def addresses_of_row(banked, name):
    for names, addresses, _ in banked:
        if name in names:
            return addresses
    return set()


def kernel_periods(text):
    for line in text.splitlines():
        fields = line.split()
        if fields[:2] == ["reg", "prologue"]:
            return int(fields[2])
    return -1


if __name__ == "__main__":
    sys.exit(main())
