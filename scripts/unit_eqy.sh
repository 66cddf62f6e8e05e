#!/usr/bin/env bash
# Proves one unit of the working tree equivalent to its file at a git revision, without assertions.
#   unit_eqy.sh TOP FILE REVISION WORKDIR
set -euo pipefail
top=$1
file=$2
rev=$3
work=$4
root=$(pwd)
rm -rf "$work"
mkdir -p "$work/old"

for tool in eqy yosys; do
  command -v "$tool" >/dev/null || { echo "eqy $top: $tool not found"; exit 1; }
done

# The old file is read from git, so the revision need not be checked out.
old="$work/old/$(basename "$file")"
git show "$rev:$file" >"$old"
old=$(realpath "$old")
new=$(realpath "$file")

common=""
for f in rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv $(cat rtl/core.f rtl/encoder.f); do
  [ "$(realpath "$f")" = "$new" ] || common="$common $root/$f"
done

# PROOF
# The flow reads the RTL with slang and SYNTHESIS defined, and so does the proof.
cat >"$work/proof.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS --top $top $common $old
prep -top $top
memory_map
flatten

[gate]
read_slang -D SYNTHESIS --top $top $common $new
prep -top $top
memory_map
flatten

[strategy sat]
use sat
depth 5
EQY

# RESULT
# Only a completed proof passes. A missing summary or an unproved partition fails.
cd "$work"
if timeout 600 eqy -f proof.eqy >eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "eqy $top: equivalent to $rev"
else
  echo "eqy $top: NOT PROVED against $rev (see $work/eqy.log)"
  grep -E "ERROR|FAIL|unproven|Failed" eqy.log | head -10
  exit 1
fi
