#!/usr/bin/env bash
# Synthesizes a block for IHP SG13G2 and reports cell area by module and the slow-corner paths.
set -euo pipefail
out=${1:-build/synth}
top=${2:-rp_encoder_top}
mkdir -p "$out"
export TMPDIR=/tmp
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
lib_typ=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
lib_slow=$pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_typ=$pdk/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_typ_1p20V_25C.lib
sram_slow=$pdk/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib
for f in "$lib_typ" "$lib_slow" "$sram_typ" "$sram_slow"; do
  [ -f "$f" ] || { echo "synth: missing $f"; exit 1; }
done
case "$top" in
  rp_tile | rp_array) list=rtl/array.f ;;
  *) list=rtl/encoder.f ;;
esac
files="rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv $(tr '\n' ' ' <$list)"

cat >"$out/$top.ys" <<YS
read_liberty -lib $lib_typ
read_liberty -lib $sram_typ
read_slang -D SYNTHESIS -D RP_SRAM_MACRO -D RP_CELL_LIB --keep-hierarchy --top $top $files
hierarchy -top $top
synth -top $top
dfflibmap -liberty $lib_typ
abc -liberty $lib_typ -D 10400
opt_clean
stat -top $top -liberty $lib_typ -liberty $sram_typ
tee -o $out/$top.tmr_copies.txt select -count */w:copy0_r */w:copy1_r */w:copy2_r
write_verilog -noattr $out/$top.netlist.v
YS
yosys -q -l "$out/$top.synth.log" -s "$out/$top.ys" >/dev/null

cat >"$out/$top.sta.tcl" <<TCL
read_liberty $lib_slow
read_liberty $sram_slow
read_verilog $out/$top.netlist.v
link_design $top
create_clock -name clk -period 10.4 [get_ports i_clk]
set_input_delay 2.0 -clock clk [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay 2.0 -clock clk [all_outputs]
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -format full -digits 3
report_wns
TCL
sta -no_init -exit "$out/$top.sta.tcl" >"$out/$top.sta.txt" 2>&1 || true

echo "synth: $top netlist and reports in $out"
grep -A3 "Chip area" "$out/$top.synth.log" | tail -4
grep -E "^wns|slack" "$out/$top.sta.txt" | tail -3
