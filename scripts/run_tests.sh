#!/usr/bin/env bash
# Builds and runs every test of dv/tests/tests.list and prints the tally.
set -u
out=${1:-build/test}
jobs=${2:-2}
list=dv/tests/tests.list
known=dv/tests/known_failures.list
vflags=(--binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL
        -Wno-UNUSEDPARAM -Wno-PINCONNECTEMPTY -Wno-GENUNNAMED -j "$jobs" -O2
        --x-initial unique --x-assign unique)
mkdir -p "$out"
passed=0
failed=0
known_count=0
declare -A built

is_known() {
  [ -f "$known" ] && grep -qE "^$1( |$)" "$known"
}

build_tb() {
  local name=$1 flist=$2 top=$3 extra=$4
  local dir="$out/$name"
  if [ -n "${built[$name]:-}" ]; then return "${built[$name]}"; fi
  mkdir -p "$dir"
  if $VERILATOR_BIN "${vflags[@]}" $extra -f "$flist" --top-module "$top" \
      -Mdir "$dir/obj" -o "../$top" >"$dir/build.log" 2>&1; then
    built[$name]=0
  else
    built[$name]=1
  fi
  return "${built[$name]}"
}

report() {
  local name=$1 status=$2 log=$3
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
  elif is_known "$name"; then
    known_count=$((known_count + 1))
    echo "KNOWN $name (listed in the known issues; see $log)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (see $log)"
  fi
}

VERILATOR_BIN=${VERILATOR:-verilator}
command -v "$VERILATOR_BIN" >/dev/null || { echo "verilator not found"; echo "0 passed, 1 failed"; exit 1; }
[ -f "$list" ] || { echo "$list missing"; echo "0 passed, 1 failed"; exit 1; }

only=${TESTS:-}
while read -r kind name rest; do
  case "$kind" in
    ''|'#'*) continue ;;
  esac
  if [ -n "$only" ] && ! [[ "$name" =~ ^($only)$ ]]; then continue; fi
  log="$out/$name.log"
  case "$kind" in
    unit)
      if build_tb "$name" "dv/unit/$name/files.f" "tb_$name" ""; then
        if timeout 600 "$out/$name/tb_$name" $rest >"$log" 2>&1 && grep -q PASS "$log" \
            && ! grep -q FAIL "$log"; then
          report "$name" pass "$log"
        else
          report "$name" fail "$log"
        fi
      else
        cp "$out/$name/build.log" "$log"
        report "$name" fail "$log"
      fi
      ;;
    top)
      if build_tb top_encoder dv/tb/files.f tb_encoder "-CFLAGS -O1"; then
        if timeout 900 "$out/top_encoder/tb_encoder" $rest >"$log" 2>&1 && grep -q PASS "$log" \
            && ! grep -q FAIL "$log"; then
          report "$name" pass "$log"
        else
          report "$name" fail "$log"
        fi
      else
        cp "$out/top_encoder/build.log" "$log"
        report "$name" fail "$log"
      fi
      ;;
    py)
      if timeout 900 bash -c "$rest" >"$log" 2>&1; then
        report "$name" pass "$log"
      else
        report "$name" fail "$log"
      fi
      ;;
    *)
      echo "unknown test kind $kind"
      failed=$((failed + 1))
      ;;
  esac
done <"$list"

[ "$known_count" -gt 0 ] && echo "$known_count known failures, listed in the README"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
