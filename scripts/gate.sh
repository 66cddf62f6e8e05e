#!/usr/bin/env bash
set -euo pipefail
out=${1:-build/gate}
# A few frames only, because the I2C configuration alone takes about 19,000 cycles.
frames=${GATE_FRAMES:-4}
net=dv/tests/cases/dense64.net
cfg=dv/tests/cases/dense64.cfg
mkdir -p "$out"
out=$(realpath "$out")

# TOOLS AND FILES
for tool in verilator iverilog vvp python3; do
  command -v "$tool" >/dev/null || { echo "gate: $tool not found"; exit 1; }
done
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
cells=$pdk/sg13g2_stdcell/verilog/sg13g2_stdcell.v
udp=$pdk/sg13g2_stdcell/verilog/sg13g2_udp.v
sram_dir=$pdk/sg13g2_sram/verilog
netlist=${GATE_NETLIST:-build/synth/orfs_rp_encoder/results/ihp-sg13g2/rp_encoder/base/1_2_yosys.v}
for f in "$cells" "$udp"; do [ -f "$f" ] || { echo "gate: missing $f"; exit 1; }; done
[ -f "$netlist" ] || { echo "gate: no netlist at $netlist, run make synth first"; exit 1; }

# RTL VECTORS
# The RTL run checks the design against the C model and writes the inputs and the packets
# that the model expects.
TESTS=top_gate_vectors bash scripts/run_tests.sh "$out/rtl" 1 | tee "$out/rtl.txt"
grep -q "^PASS  top_gate_vectors" "$out/rtl.txt" || { echo "gate: RTL run of the vector test failed"; exit 1; }
rm -rf "$out/vectors"
mkdir -p "$out/vectors"
"$out/rtl/build_top_encoder/tb_encoder" +test=gate_vectors +seed=48 +frames="$frames" +net=$net +cfg=$cfg \
  +vectors="$out/vectors" +verilator+coverage+file+"$out/rtl_vectors.dat" >"$out/rtl_vectors.log" 2>&1
grep -q "PASS: gate_vectors" "$out/rtl_vectors.log" || { echo "gate: vector run failed, see $out/rtl_vectors.log"; exit 1; }

# NETLIST
# The testbench loads the tile memories through the macro instances of the netlist, whose
# names depend on how far synthesis flattened the hierarchy.
python3 dv/gate/macro_paths.py "$netlist" rp_encoder_top >"$out/macro_paths.svh"
srams=$(grep -oE 'RM_IHPSG13_1P_[0-9]+x[0-9]+_c2_bm_bist' "$netlist" | sort -u)
[ -n "$srams" ] || { echo "gate: no SRAM macro in $netlist"; exit 1; }
models=()
for m in $srams; do models+=("$sram_dir/$m.v"); done
# The SRAM models drive their timing-checked inputs from the specify block, which Icarus
# leaves out here, so their functional view is taken instead.
iverilog -g2012 -gno-specify -DFUNCTIONAL -I "$out" -s tb_gate -o "$out/tb_gate.vvp" "$udp" \
  "$cells" "$sram_dir/RM_IHPSG13_1P_core_behavioral_bm_bist.v" "${models[@]}" "$netlist" \
  dv/gate/tb_gate.sv >"$out/iverilog.log" 2>&1 || { tail -20 "$out/iverilog.log"; echo "gate: compile failed"; exit 1; }

# REPLAY
start=$(date +%s)
vvp -n "$out/tb_gate.vvp" +vectors="$out/vectors" +cfg=$cfg | tee "$out/gate.log"
echo "gate: $frames frames of dense64 at II 32 on $netlist in $(($(date +%s) - start)) s"
grep -q "^PASS: gate" "$out/gate.log" || { echo "gate: FAIL"; exit 1; }
