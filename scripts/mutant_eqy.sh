#!/usr/bin/env bash
# Proves a mutated unit equivalent to the original with eqy.
#   mutant_eqy.sh TOP ORIGINAL MUTATED WORKDIR
set -euo pipefail
top=$1
gold=$(realpath "$2")
gate=$(realpath "$3")
work=$4
root=$(pwd)
rm -rf "$work"
mkdir -p "$work"
common=""
for f in rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv $(cat rtl/core.f rtl/encoder.f); do
  [ "$(realpath "$f")" = "$gold" ] || common="$common $root/$f"
done
cat >"$work/proof.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS --top $top $common $gold
prep -top $top
memory_map
flatten

[gate]
read_slang -D SYNTHESIS --top $top $common $gate
prep -top $top
memory_map
flatten

[strategy sat]
use sat
depth 5
EQY
cd "$work"
timeout 600 eqy -f proof.eqy
