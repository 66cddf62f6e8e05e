#!/usr/bin/env python3
import argparse
import hashlib
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
PACKAGES = ("rtl/pkg/rp_pkg.sv", "rtl/pkg/rp_sched_pkg.sv", "rtl/pkg/rp_reg_pkg.sv")
FILE_LISTS = ("rtl/core.f", "rtl/encoder.f", "rtl/trigger.f")
DEFINES = ("RP_SRAM_MACRO", "RP_CELL_LIB")

# FLOW INPUTS
# Every unit run reads these, so a change to any of them changes every unit's hash.
FLOW_FILES = ("syn/orfs/synth.mk", "syn/orfs/unit.mk", "syn/orfs/unit.sdc")
FLOW_GLOB = "syn/orfs/unit_*.tcl"


class SourceError(Exception):
    pass


def listed_files():
    files = set()
    for name in FILE_LISTS:
        for line in (REPO / name).read_text().splitlines():
            if line.strip():
                files.add(line.strip())
    return list(PACKAGES) + sorted(files)


def unit_sources(unit):
    # The flow reads the union of the file lists and elaborates the unit alone. Slang keeps the
    # files that its hierarchy references, with the SRAM macros and library cells left unknown.
    with tempfile.TemporaryDirectory() as scratch:
        depfile = Path(scratch) / "deps"
        command = ["slang", "-q", "--top", unit, "--ignore-unknown-modules", "--depfile-trim",
                   "--Mall", str(depfile)]
        command += [f"-D{name}" for name in DEFINES]
        command += listed_files()
        run = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
        if run.returncode != 0 or not depfile.is_file():
            raise SourceError(f"slang could not elaborate {unit}: {run.stdout}{run.stderr}".strip())
        names = depfile.read_text().split()
    sources = sorted({name for name in names if name.endswith(".sv")})
    if not any(Path(name).stem == unit for name in sources):
        raise SourceError(f"slang lists no file of {unit}")
    return sources


def flow_files():
    return list(FLOW_FILES) + sorted(str(path.relative_to(REPO)) for path in REPO.glob(FLOW_GLOB))


def source_hash(unit):
    digest = hashlib.sha256()
    for name in unit_sources(unit) + flow_files():
        path = REPO / name
        if not path.is_file():
            raise SourceError(f"missing {name}")
        digest.update(name.encode() + b"\0")
        digest.update(path.read_bytes() + b"\0")
    return digest.hexdigest()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true", help="print the files behind the hash")
    parser.add_argument("unit")
    args = parser.parse_args()
    try:
        if args.list:
            print("\n".join(unit_sources(args.unit) + flow_files()))
        else:
            print(source_hash(args.unit))
    except SourceError as error:
        print(f"unit_sources: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
