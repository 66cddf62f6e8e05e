#!/usr/bin/env bash
# Proves a mutated unit equivalent to the original with eqy.
#   mutant_eqy.sh TOP ORIGINAL MUTATED WORKDIR [RULES]
# Without RULES, registers are paired by name and every partition is proved from any state.
# With RULES, both designs start from their reset state, the eqy sections in RULES are added
# (usually the nets left unpaired, so that the proof follows their state), and a partition
# that induction leaves open goes to PDR. Only a run that proves every partition passes.
set -uo pipefail
top=$1
gold=$(realpath "$2")
gate=$(realpath "$3")
work=$4
rules=${5:-}
root=$(pwd)
rm -rf "$work"
mkdir -p "$work"

for tool in eqy yosys; do
  command -v "$tool" >/dev/null || { echo "eqy $top: $tool not found"; exit 1; }
done
if [ -n "$rules" ]; then
  [ -f "$rules" ] || { echo "eqy $top: rules $rules missing"; exit 1; }
  rules=$(realpath "$rules")
fi

common=""
for f in rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv $(cat rtl/core.f rtl/encoder.f); do
  [ "$(realpath "$f")" = "$gold" ] || common="$common $root/$f"
done

# RESET STATE
# One simulated cycle with i_rst_n low writes the reset value of every flop with a reset as
# its initial value. Flops without a reset stay unknown.
init=""
[ -n "$rules" ] && init="sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w"

# PROOF
cat >"$work/proof.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS --top $top $common $gold
prep -top $top
memory_map
flatten
$init

[gate]
read_slang -D SYNTHESIS --top $top $common $gate
prep -top $top
memory_map
flatten
$init

[strategy sat]
use sat
depth 5
EQY
if [ -n "$rules" ]; then
  cat "$rules" >>"$work/proof.eqy"
  # One partition per net rather than per bit keeps the run to about a minute.
  cat >>"$work/proof.eqy" <<EQY

[collect $top]
join *

[strategy pdr]
use sby
engine abc pdr
EQY
fi

# RESULT
# A failed, undecided or timed-out partition fails the proof.
cd "$work"
if timeout 600 eqy -f proof.eqy >eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "eqy $top: mutant proved equivalent"
else
  echo "eqy $top: NOT PROVED (see $work/eqy.log)"
  grep -E "ERROR|Failed|Could not" eqy.log | head -10
  exit 1
fi
