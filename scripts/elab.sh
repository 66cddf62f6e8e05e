#!/usr/bin/env bash
# Elaborates each shipped build in Yosys and fails on latches, loops and bad drivers.
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
pkgs="rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv"
status=0
for build in array:rp_array core,encoder:rp_encoder_top core,trigger:rp_trigger_top; do
  lists=${build%%:*}
  top=${build##*:}
  files=$pkgs
  for list in ${lists//,/ }; do files="$files $(tr '\n' ' ' <rtl/$list.f)"; done
  # The clock gate holds an intended latch, so it is checked as a black box. The table latches
  # are exempt by their source line, the single statement of rp_latch, so any other latch fails.
  cat >"$out/$top.ys" <<YS
read_slang -D SYNTHESIS --blackboxed-module rp_clk_gate --top $top $files
hierarchy -top $top
proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u t:\$dlatch a:src=rtl/common/rp_latch.sv:* %i %d
check -assert -noinit
YS
  if yosys -q -l "$out/$top.log" -s "$out/$top.ys" >/dev/null 2>&1; then
    echo "elab $top: no latch, loop, undriven or multiply driven net"
  else
    echo "elab $top: FAILED (see $out/$top.log)"
    grep -iE "warning|error|assert" "$out/$top.log" | head -20
    status=1
  fi
done
exit $status
