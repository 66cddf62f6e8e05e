#!/usr/bin/env bash
# Builds and runs a unit bench in Icarus, on the unit as yosys elaborates it, so that unknown
# values stay unknown in simulation.
#   icarus_unit.sh NAME OUT [build|run|all]
# dv/unit/NAME/dut.f lists the unit for read_slang (with its --top), and bench.f the files
# that Icarus compiles beside it. Exit status 2 means the bench did not build.
set -uo pipefail
name=$1
out=$2
step=${3:-all}
dir=dv/unit/$name
mkdir -p "$out"

build() {
  local tool
  for tool in yosys iverilog vvp; do
    command -v "$tool" >/dev/null || { echo "icarus $name: $tool not found"; return 1; }
  done
  for f in "$dir/dut.f" "$dir/bench.f"; do
    [ -f "$f" ] || { echo "icarus $name: $f missing"; return 1; }
  done
  rm -f "$out/dut.v" "$out/tb.vvp"

  # Icarus 13 takes neither the unit's constant arrays nor its assertions, so it simulates
  # the netlist that read_slang and proc give, before any optimisation. An out-of-range read
  # stays x there, as it is in a four-state simulation of the source.
  yosys -q -l "$out/yosys.log" -p "read_slang -D SYNTHESIS -f $dir/dut.f; proc; flatten;
    write_verilog -noattr $out/dut.v" >/dev/null || {
    echo "icarus $name: yosys failed (see $out/yosys.log)"
    return 1
  }
  iverilog -g2012 -o "$out/tb.vvp" -s "tb_$name" "$out/dut.v" $(grep -v '^#' "$dir/bench.f") \
    >"$out/iverilog.log" 2>&1 || {
    cat "$out/iverilog.log"
    echo "icarus $name: iverilog failed"
    return 1
  }
}

run() {
  [ -f "$out/tb.vvp" ] || { echo "icarus $name: no build in $out"; return 1; }
  vvp -n "$out/tb.vvp" >"$out/run.log" 2>&1
  local code=$?
  cat "$out/run.log"
  [ "$code" -eq 0 ] && grep -q '^PASS' "$out/run.log" && ! grep -q FAIL "$out/run.log"
}

case "$step" in
  build) build || exit 2 ;;
  run) run ;;
  all) { build || exit 2; } && run ;;
  *) echo "usage: icarus_unit.sh NAME OUT [build|run|all]"; exit 2 ;;
esac
