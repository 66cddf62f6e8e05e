#!/usr/bin/env bash
# Builds and runs every test of dv/tests/tests.list in parallel and prints the tally.
# Simulation builds carry line and user coverage (COVERAGE=0 leaves it out); every run
# writes OUT/coverage/NAME.dat for make coverage.
set -u
out=${1:-build/test}
jobs=${2:-4}
list=dv/tests/tests.list
known=dv/tests/known_failures.list
only=${TESTS:-}
verilator_bin=${VERILATOR:-verilator}
# The full upset campaigns simulate 200,000 cycles of the whole block with coverage, which took
# over 900 s on a CI machine running four tests at once, so a run may take up to 30 minutes.
limit=${TEST_TIMEOUT:-1800}
vflags=(--binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL
        -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY -Wno-GENUNNAMED -j 2 -O2
        --x-initial unique --x-assign unique)
[ "${COVERAGE:-1}" = 0 ] || vflags+=(--coverage-line --coverage-user)
# Run-time code at -O1. Code that runs once, such as the registration of every coverage point,
# is left at -O0, because at -O1 that one function takes gcc longer than the rest of the build.
top_flags="--timescale 1ns/1ps -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0
  -CFLAGS -I$PWD/dv/model $PWD/dv/model/rp_model.c"
mkdir -p "$out" "$out/coverage"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

command -v "$verilator_bin" >/dev/null || { echo "verilator not found"; echo "0 passed, 1 failed"; exit 1; }
[ -f "$list" ] || { echo "$list missing"; echo "0 passed, 1 failed"; exit 1; }

# TEST LIST
names=()
kinds=()
args=()
while read -r kind name rest; do
  case "$kind" in
    ''|'#'*) continue ;;
  esac
  if [ -n "$only" ] && ! [[ "$name" =~ ^($only)$ ]]; then continue; fi
  names+=("$name")
  kinds+=("$kind")
  args+=("$rest")
done <"$list"

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# BUILDS
build() {
  local name=$1 flist=$2 top=$3 extra=$4
  local dir="$out/build_$name"
  rm -rf "$dir"
  mkdir -p "$dir"
  if $verilator_bin "${vflags[@]}" $extra -f "$flist" --top-module "$top" \
      -Mdir "$dir/obj" -o "../$top" >"$dir/build.log" 2>&1; then
    touch "$dir/ok"
  fi
}

need_top=0
need_trig=0
for i in "${!names[@]}"; do
  case "${kinds[$i]}" in
    unit) throttle; build "${names[$i]}" "dv/unit/${names[$i]}/files.f" "tb_${names[$i]}" "" & ;;
    top) need_top=1 ;;
    trig) need_trig=1 ;;
  esac
done
if [ "$need_top" -eq 1 ]; then
  throttle
  build top_encoder dv/tb/files.f tb_encoder "$top_flags" &
fi
if [ "$need_trig" -eq 1 ]; then
  throttle
  build top_trigger dv/tb/files_trigger.f tb_trigger "$top_flags" &
fi
wait

# RUNS
run() {
  local i=$1
  local name=${names[$i]} kind=${kinds[$i]} rest=${args[$i]}
  local log="$out/$name.log" status=fail code
  case "$kind" in
    unit | top | trig)
      local dir exe
      case "$kind" in
        unit) dir="$out/build_$name" exe="$dir/tb_$name" ;;
        top) dir="$out/build_top_encoder" exe="$dir/tb_encoder" ;;
        trig) dir="$out/build_top_trigger" exe="$dir/tb_trigger" ;;
      esac
      rm -f "$out/coverage/$name.dat"
      if [ ! -f "$dir/ok" ]; then
        cp "$dir/build.log" "$log"
      else
        timeout "$limit" "$exe" $rest +verilator+coverage+file+"$out/coverage/$name.dat" >"$log" 2>&1
        code=$?
        [ "$code" -eq 124 ] && echo "FAIL: stopped after the limit of $limit s" >>"$log"
        [ "$code" -eq 0 ] && grep -q PASS "$log" && ! grep -q FAIL "$log" && status=pass
      fi
      ;;
    py)
      timeout "$limit" bash -c "$rest" >"$log" 2>&1
      code=$?
      [ "$code" -eq 124 ] && echo "FAIL: stopped after the limit of $limit s" >>"$log"
      [ "$code" -eq 0 ] && status=pass
      ;;
    *)
      echo "unknown test kind $kind" >"$log"
      ;;
  esac
  echo "$status" >"$out/$name.status"
}

for i in "${!names[@]}"; do
  rm -f "$out/${names[$i]}.status"
  throttle
  run "$i" &
done
wait

# TALLY
passed=0
failed=0
known_count=0
for name in "${names[@]}"; do
  status=$(cat "$out/$name.status" 2>/dev/null || echo fail)
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif [ -f "$known" ] && grep -qE "^$name( |$)" "$known"; then
    known_count=$((known_count + 1))
    echo "KNOWN $name (in the known issues; see $out/$name.log)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (see $out/$name.log)"
  fi
done

[ "$known_count" -gt 0 ] && echo "$known_count known failures, listed in the README"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
