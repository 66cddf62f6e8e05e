#!/usr/bin/env bash
set -euo pipefail
out=${1:-build/gate}
variant=${2:-encoder}
net=dv/tests/cases/dense64.net
cfg=dv/tests/cases/dense64.cfg
limit=${GATE_TIMEOUT:-5400}
mkdir -p "$out"
out=$(realpath "$out")

case "$variant" in
  encoder)
    top=rp_encoder_top
    bench=dv/gate/tb_gate.sv
    # A few frames only, because the I2C configuration alone takes about 47,000 cycles.
    frames=${GATE_FRAMES:-4}
    default_netlist=build/synth/orfs_rp_encoder/results/ihp-sg13g2/rp_encoder/base/1_2_yosys.v
    tools="verilator iverilog vvp python3 timeout"
    ;;
  trigger)
    top=rp_trigger_top
    bench=dv/gate/tb_gate_trigger.sv
    frames=${GATE_FRAMES:-8}
    seed=${GATE_SEED:-50}
    default_netlist=build/synth/orfs_rp_trigger/results/ihp-sg13g2/rp_trigger/base/1_2_yosys.v
    tools="gcc verilator iverilog vvp python3 timeout"
    ;;
  *)
    echo "gate: unknown variant $variant"
    exit 1
    ;;
esac

# TOOLS AND FILES
for tool in $tools; do
  command -v "$tool" >/dev/null || { echo "gate: $tool not found"; exit 1; }
done
pdk=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
cells=$pdk/sg13g2_stdcell/verilog/sg13g2_stdcell.v
udp=$pdk/sg13g2_stdcell/verilog/sg13g2_udp.v
sram_dir=$pdk/sg13g2_sram/verilog
netlist=${GATE_NETLIST:-$default_netlist}
for f in "$cells" "$udp" "$sram_dir/RM_IHPSG13_1P_core_behavioral_bm_bist.v"; do
  [ -f "$f" ] || { echo "gate: missing $f"; exit 1; }
done
[ -f "$netlist" ] || { echo "gate: no netlist at $netlist, run make synth$([ "$variant" = trigger ] && echo -trigger) first"; exit 1; }
grep -q "^module $top\b" "$netlist" || { echo "gate: no module $top in $netlist"; exit 1; }
rm -rf "$out/vectors"
mkdir -p "$out/vectors"

# EXPECTED VALUES
if [ "$variant" = encoder ]; then
  # The RTL run checks the design against the C model and writes the inputs and the packets
  # that the model expects. It is built without coverage, which would only slow the build.
  COVERAGE=${COVERAGE:-0} TESTS=top_gate_vectors bash scripts/run_tests.sh "$out/rtl" 1 | tee "$out/rtl.txt"
  grep -q "^PASS  top_gate_vectors" "$out/rtl.txt" || { echo "gate: RTL run of the vector test failed"; exit 1; }
  "$out/rtl/build_top_encoder/tb_encoder" +test=gate_vectors +seed=48 +frames="$frames" +net=$net +cfg=$cfg \
    +vectors="$out/vectors" +verilator+coverage+file+"$out/rtl_vectors.dat" >"$out/rtl_vectors.log" 2>&1
  grep -q "PASS: gate_vectors" "$out/rtl_vectors.log" || { echo "gate: vector run failed, see $out/rtl_vectors.log"; exit 1; }
  sources=()
else
  # The frames, the scorer settings, the decisions and the packets come from the C model.
  gcc -O2 -std=c99 -Wall -I dv/model -o "$out/trigger_vectors" dv/gate/trigger_vectors.c dv/model/rp_model.c
  "$out/trigger_vectors" $net "$seed" "$frames" "$out/vectors"
  sources=(rtl/pkg/rp_pkg.sv rtl/pkg/rp_reg_pkg.sv dv/bfm/rp_i2c_master.sv)

  # The same bench runs on the RTL first, so that a mismatch on the netlist is not one of the
  # bench or the vectors. The RTL memories are loaded through the RTL testbenches' backdoor.
  rm -rf "$out/rtl"
  mkdir -p "$out/rtl"
  cat >"$out/rtl/macro_paths.svh" <<'SVH'
  `include "rp_backdoor_paths.svh"
`define RP_BD_TILE_BODY(row, col) `RP_BD_TILE_WRITE(row, col)
  task automatic load_memories();
    for (int tile = 0; tile < TILES; tile++)
      for (int addr = 0; addr < STEPS; addr++)
        for (int weight = 0; weight < 2; weight++) begin
          logic [63:0] word = weight ? wgt_image[tile][addr] : sched_image[tile][addr];
          case (tile)
            `RP_BD_EACH_TILE
            default: $fatal(1, "no tile %0d", tile);
          endcase
        end
  endtask
SVH
  verilator --binary --timing --assert -Wno-fatal -O2 --x-initial unique --x-assign unique --timescale 1ns/1ps \
    -j 2 --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
    -I"$out/rtl" -Idv/tb rtl/pkg/rp_pkg.sv rtl/pkg/rp_sched_pkg.sv rtl/pkg/rp_reg_pkg.sv $(cat rtl/core.f rtl/trigger.f) \
    dv/bfm/rp_i2c_master.sv dv/gate/tb_gate_trigger.sv --top-module tb_gate_trigger -Mdir "$out/rtl/obj" \
    -o ../tb_gate_trigger >"$out/rtl/build.log" 2>&1 || { tail -20 "$out/rtl/build.log"; echo "gate: RTL build failed"; exit 1; }
  timeout "$limit" "$out/rtl/tb_gate_trigger" +vectors="$out/vectors" +cfg=$cfg >"$out/rtl.log" 2>&1 || true
  grep -q "^PASS: gate_trigger" "$out/rtl.log" || { tail -20 "$out/rtl.log"; echo "gate: RTL run failed, see $out/rtl.log"; exit 1; }
  grep "^gate:" "$out/rtl.log" | sed 's/^gate:/gate: RTL,/'
fi

# NETLIST
# The testbench loads the tile memories through the macro instances of the netlist, whose
# names depend on how far synthesis flattened the hierarchy.
python3 dv/gate/macro_paths.py "$netlist" $top >"$out/macro_paths.svh"
srams=$(grep -oE 'RM_IHPSG13_1P_[0-9]+x[0-9]+_c2_bm_bist' "$netlist" | sort -u)
[ -n "$srams" ] || { echo "gate: no SRAM macro in $netlist"; exit 1; }
models=()
for m in $srams; do
  [ -f "$sram_dir/$m.v" ] || { echo "gate: missing $sram_dir/$m.v"; exit 1; }
  models+=("$sram_dir/$m.v")
done
# The SRAM models drive their timing-checked inputs from the specify block, which Icarus
# leaves out here, so their functional view is taken instead.
iverilog -g2012 -gno-specify -DFUNCTIONAL -I "$out" -s "$(basename "$bench" .sv)" -o "$out/tb_gate.vvp" "$udp" \
  "$cells" "$sram_dir/RM_IHPSG13_1P_core_behavioral_bm_bist.v" "${models[@]}" "$netlist" "${sources[@]}" \
  "$bench" >"$out/iverilog.log" 2>&1 || { tail -20 "$out/iverilog.log"; echo "gate: compile failed"; exit 1; }

# RUN
start=$(date +%s)
set +e
timeout "$limit" vvp -n "$out/tb_gate.vvp" +vectors="$out/vectors" +cfg=$cfg 2>&1 | tee "$out/gate.log"
rc=${PIPESTATUS[0]}
set -e
[ $rc -ne 124 ] || { echo "gate: FAIL, time-out after $limit s"; exit 1; }
echo "gate: $variant, $frames frames of dense64 at II 32 on $netlist in $(($(date +%s) - start)) s"
[ $rc -eq 0 ] && grep -q "^PASS: gate" "$out/gate.log" || { echo "gate: FAIL"; exit 1; }
