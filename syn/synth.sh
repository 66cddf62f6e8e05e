#!/usr/bin/env bash
# Synthesizes a block with the flow's own Yosys script, then reports area per unit and slow-corner timing.
set -euo pipefail
out=${1:-build/synth}
top=${2:-rp_encoder_top}
root=$(pwd)
mkdir -p "$out"
out=$(realpath "$out")
export TMPDIR=/tmp

case "$top" in
  rp_tile)
    config=$root/syn/orfs/unit.mk
    sdc=$root/syn/orfs/unit.sdc
    nickname=rp_tile
    scopes=tile
    macros=2
    export UNIT=rp_tile
    # The unit SDC takes its port budgets from the flow's environment, which plain sta lacks.
    export UNIT_BUDGET_TCL=$root/syn/orfs/unit_budget.tcl
    export DESIGN_NAME=rp_tile
    ;;
  rp_encoder_top)
    config=$root/syn/orfs/encoder.mk
    sdc=$root/syn/orfs/encoder.sdc
    nickname=rp_encoder
    scopes=tile,core,encoder
    macros=32
    ;;
  rp_trigger_top)
    config=$root/syn/orfs/trigger.mk
    sdc=$root/syn/orfs/trigger.sdc
    nickname=rp_trigger
    scopes=tile,core,trigger
    macros=35
    ;;
  *)
    echo "synth: no flow configuration for $top"
    exit 1
    ;;
esac

# TOOLS AND LIBRARIES
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "synth: FLOW_HOME is not set to the flow"; exit 1; }
for tool in yosys sta python3 make; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found"; exit 1; }
done
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
lib_typ=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
lib_slow=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_typ=$(ls "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_typ_1p20V_25C.lib)
sram_slow=$(ls "$pdk"/sg13g2_sram/lib/RM_IHPSG13_1P_*_slow_1p08V_125C.lib)
for f in "$lib_typ" "$lib_slow" $sram_typ $sram_slow; do
  [ -f "$f" ] || { echo "synth: missing $f"; exit 1; }
done

# SYNTHESIS
# The canonicalize and synthesis steps of the flow, with its scripts and the settings of
# syn/orfs, so the netlist is the one placement would start from.
work=$out/orfs_$nickname
rm -rf "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
  do-yosys-canonicalize do-yosys >"$out/$top.flow.log" 2>&1 || {
  tail -30 "$out/$top.flow.log"
  echo "synth: flow synthesis failed, see $out/$top.flow.log"
  exit 1
}
netlist=$work/results/ihp-sg13g2/$nickname/base/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth: no netlist at $netlist"; exit 1; }
cp "$work/reports/ihp-sg13g2/$nickname/base/synth_stat.txt" "$out/$top.synth_stat.txt"

# AREA PER UNIT
yosys -q -l "$out/$top.json.log" -p "$(printf 'read_liberty -lib %s; ' "$lib_typ" $sram_typ) \
  read_verilog $netlist; hierarchy -top $top; write_json $out/$top.json" >/dev/null
python3 syn/synth_report.py --json "$out/$top.json" --top "$top" --units syn/units.list --scopes $scopes \
  --macros $macros "$lib_typ" $sram_typ | tee "$out/$top.area.txt"

# TIMING
# Paths from reset are left out: before placement the reset net is one unbuffered net with a
# fanout of every flop, so its delay here says nothing about the placed design. The release is
# timed by the layout units instead, from the synchronizer to its output in the reset class and
# from each unit's reset input to its flops, and the tree between them is a requirement on the
# top level. In the tile, the reset input stands for the synchronizer outside it. In the tops,
# the synchronizer flops are found by name at any depth, so that a change in how the
# synchronizer is built does not leave reset paths in the report.
case "$top" in
  rp_tile) reset_from='[get_ports i_rst_n]' ;;
  *) reset_from='$reset_regs' ;;
esac

cat >"$out/$top.sta.tcl" <<TCL
read_liberty $lib_slow
$(for f in $sram_slow; do echo "read_liberty $f"; done)
read_verilog $netlist
link_design $top
read_sdc $sdc
set reset_regs {}
foreach cell [all_registers -cells] {
  if {[string match "*rst_sync*" [get_full_name \$cell]]} { lappend reset_regs \$cell }
}
if {"$top" != "rp_tile" && [llength \$reset_regs] == 0} {
  puts "Error: no reset synchronizer flop in $top"
  exit 1
}
puts "reset synchronizer flops: [llength \$reset_regs]"
set_false_path -from $reset_from

set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set starts [concat [all_registers -clock_pins] [get_pins -of_objects \$macros -filter "name == A_CLK"]]
# A table latch input borrows from the transparent phase and shows zero slack, so paths end
# at flops, macros and clock gate enables. Paths through the latches end at flops.
set gates [get_cells -hierarchical -filter "ref_name == sg13g2_lgcp_1"]
set ends [concat [all_registers -edge_triggered -data_pins] \
  [get_pins -of_objects \$macros -filter "direction == input && name != A_CLK"] \
  [get_pins -of_objects \$gates -filter "name == GATE"]]

puts "SECTION worst register-to-register path, slow corner"
report_checks -path_delay max -from \$starts -to \$ends -format full -digits 3
puts "SECTION register-to-register endpoints with negative slack"
report_checks -path_delay max -from \$starts -to \$ends -format end -group_path_count 1000 \
  -endpoint_path_count 1 -slack_max 0.0 -digits 3
puts "SECTION worst slack"
set worst [find_timing_paths -path_delay max -from \$starts -to \$ends]
puts "worst slack max [format %.3f [get_property [lindex \$worst 0] slack]]"
TCL
(cd "$root" && sta -no_init -exit "$out/$top.sta.tcl") >"$out/$top.sta.txt" 2>&1 || {
  tail -20 "$out/$top.sta.txt"
  echo "synth: timing step failed, see $out/$top.sta.txt"
  exit 1
}
for section in "worst register-to-register path" "endpoints with negative slack" "worst slack"; do
  grep -q "SECTION .*$section" "$out/$top.sta.txt" || { echo "synth: timing report lacks '$section'"; exit 1; }
done
grep -q "data arrival time" "$out/$top.sta.txt" || { echo "synth: timing report has no path"; exit 1; }
grep -q "^worst slack" "$out/$top.sta.txt" || { echo "synth: timing report has no worst slack"; exit 1; }
# A constraint that matched nothing leaves its paths timed wrongly, so it fails the step too.
bad='^(Error|Warning [0-9]+:.*(not found|no valid objects|not a valid))'
if grep -qE "$bad" "$out/$top.sta.txt"; then
  grep -E "$bad" "$out/$top.sta.txt"
  echo "synth: timing step reported an error"
  exit 1
fi

echo "synth: $top netlist $netlist, reports in $out"
awk '/SECTION worst register/,/slack \(/ { if ($0 ~ /Startpoint|Endpoint|data arrival|slack \(/) print }' \
  "$out/$top.sta.txt"
grep "^worst slack" "$out/$top.sta.txt"
