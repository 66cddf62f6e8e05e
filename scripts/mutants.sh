#!/usr/bin/env bash
# Draws one-line RTL faults into the mutant table and runs them against their tests.
#   mutants.sh draw N SEED [RE] add N rows drawn with shuf over the unit files
#                              (only those matching the regular expression RE)
#   mutants.sh run all|ci OUT [JOBS]  apply each row to a copy of the tree and run its test
#                              (a row whose test is "eqy" or "eqy_reset" needs a proof of
#                              equivalence, and one whose bench has a dut.f runs in Icarus)
set -uo pipefail
table=dv/mutants/mutants.tsv
costs=dv/tests/costs.tsv
source scripts/costs.sh
cmd=${1:-run}

# UNITS AND THEIR TESTS
declare -A unit_test=(
  [rtl/array/rp_tile_compute.sv]=tile_compute
  [rtl/array/rp_tile_switch.sv]=tile_switch
  [rtl/array/rp_tile_mem.sv]=tile_mem
  [rtl/array/rp_tile_maint.sv]=tile_mem
  [rtl/array/rp_tile_ctrl.sv]=tile_mem
  [rtl/common/rp_secded_enc.sv]=secded
  [rtl/common/rp_secded_dec.sv]=secded
  [rtl/common/rp_tmr_reg.sv]=tmr
  [rtl/common/rp_rst_sync.sv]=tmr
  [rtl/core/rp_fe_port.sv]=fe_seq
  [rtl/core/rp_edge_reg.sv]=fe_seq
  [rtl/core/rp_sequencer.sv]=fe_seq
  [rtl/core/rp_cfg_store.sv]=cfg
  [rtl/core/rp_upset_mon.sv]=cfg
  [rtl/core/rp_regfile.sv]=i2c
  [rtl/core/rp_i2c_target.sv]=i2c
  [rtl/array/rp_tile.sv]=array
  [rtl/array/rp_array.sv]=array
  [rtl/core/rp_egress.sv]=uplink
  [rtl/core/rp_uplink_fmt.sv]=uplink
  [rtl/core/rp_scorer.sv]=scorer
  [rtl/core/rp_raw_pipe.sv]=raw_pipe
  [rtl/core/rp_raw_store.sv]=raw_pipe
  [rtl/core/rp_raw_readout.sv]=raw_pipe
  [rtl/core/rp_raw_queue.sv]=raw_pipe
  [rtl/core/rp_selftest.sv]=selftest
  [rtl/core/rp_cfg_table.sv]=cfg_table
)

# OPERATORS, tried in this order on a drawn line
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ || / \&\& /'
  's/ & / | /'
  's/ | / \& /'
  's/ + / - /'
  's/ - / + /'
  's/ < / <= /'
  's/ >= / > /'
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/if (\(.*\)) begin/if (!(\1)) begin/'
)

control_words='state|valid|req|run|sync|phase|step|count|cnt|pending|busy|allow|accept|tok|en\b|_en|wr|we\b|_we|done|stop|start|ptr|idx|sel'

draw() {
  local count=$1 seed=$2 only=${3:-.}
  local cand
  cand=$(mktemp)
  for file in $(printf '%s\n' "${!unit_test[@]}" | sort); do
    [ -f "$file" ] || continue
    [[ "$file" =~ $only ]] || continue
    # Candidate lines: logic statements between the first port list and the assertions.
    awk -v f="$file" '
      /ASSERTIONS/ { stop = 1 }
      stop { next }
      /^\s*\/\// { next }
      /(assign |<=|=)/ && !/localparam|parameter|input|output|logic \[|^\s*\./ { print f "\t" NR "\t" $0 }
    ' "$file" >>"$cand"
  done
  local half=$((count / 2))
  local next_id
  next_id=$(($(grep -v '^#' "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed 's/^0//') + 1))
  for pool in control datapath; do
    local want=$half
    [ "$pool" = datapath ] && want=$((count - half))
    if [ "$pool" = control ]; then
      grep -iE "$control_words" "$cand"
    else
      grep -viE "$control_words" "$cand"
    fi | shuf --random-source=<(yes "$seed") | while IFS=$'\t' read -r file line text; do
      [ "$want" -gt 0 ] || break
      for op in "${operators[@]}"; do
        new=$(printf '%s\n' "$text" | sed "$op")
        if [ "$new" != "$text" ]; then
          printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tno\n' "$next_id" "$file" "$line" "$pool" \
            "$op" "$(echo "$text" | sed 's/^\s*//')" "$(echo "$new" | sed 's/^\s*//')" \
            "${unit_test[$file]}" >>"$table"
          next_id=$((next_id + 1))
          want=$((want - 1))
          break
        fi
      done
      echo "$next_id $want" >"$cand.state"
    done
    if [ -f "$cand.state" ]; then read -r next_id _ <"$cand.state"; fi
  done
  rm -f "$cand" "$cand.state"
}

one() {
  local out=$1 id=$2 file=$3 line=$4 op=$5 old=$6 test=$7
  local tree="$out/$id" result="$out/$id.result" log="$out/$id.log"
  rm -rf "$tree"
  mkdir -p "$tree"
  tar --exclude="./build" --exclude="./build_*" --exclude="./.git" -cf - . | tar -C "$tree" -xf -
  local target="$tree/$file"
  local current
  current=$(sed -n "${line}p" "$target" | sed 's/^\s*//')
  if [ "$current" != "$old" ]; then
    # The line moved: take the one line that still holds the drawn text.
    local hits
    hits=$(awk -v t="$old" '{ s = $0; sub(/^[ \t]+/, "", s); if (s == t) print NR }' "$target")
    if [ "$(echo "$hits" | grep -c .)" -ne 1 ]; then
      echo "GONE $id $file:$line (the drawn line is gone)" >"$result"
      rm -rf "$tree"
      return
    fi
    line=$hits
  fi
  sed -i "${line}${op}" "$target"
  if [ "$test" = eqy ] || [ "$test" = eqy_reset ]; then
    # An equivalent mutant is closed by a proof against the unmutated unit instead of a test.
    # An eqy_reset row is proved from the reset state, with the rules in its own file.
    local top rules=()
    top=$(basename "$file" .sv)
    [ "$test" = eqy_reset ] && rules=("dv/mutants/eqy/$id.eqy")
    if bash scripts/mutant_eqy.sh "$top" "$file" "$target" "$out/$id.eqy" "${rules[@]}" \
        >"$log" 2>&1; then
      echo "EQUIVALENT $id proved by $test" >"$result"
    else
      echo "SURVIVED $id $file:$line (no equivalence proof)" >"$result"
    fi
    rm -rf "$tree"
    return
  fi
  if [ -f "dv/unit/$test/dut.f" ]; then
    # A four-state bench is built and run in Icarus. A build that fails is no kill.
    if ! (cd "$tree" && bash scripts/icarus_unit.sh "$test" obj build >"$log" 2>&1); then
      echo "NOBUILD $id $file:$line" >"$result"
      rm -rf "$tree"
      return
    fi
    (cd "$tree" && timeout 600 bash scripts/icarus_unit.sh "$test" obj run >>"$log" 2>&1)
    local code=$?
    if [ "$code" -eq 124 ]; then
      echo "SURVIVED $id $file:$line (a wall-clock time-out is no kill)" >"$result"
    elif [ "$code" -eq 0 ]; then
      echo "SURVIVED $id $file:$line ($test)" >"$result"
    else
      echo "KILLED $id by $test" >"$result"
    fi
    rm -rf "$tree"
    return
  fi
  # Only the test's own unit bench is built, at -O0 and on one core, because rows run side by
  # side and a unit run takes seconds. Its cycle watchdog ends a hung run.
  if ! (cd "$tree" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -j 1 -MAKEFLAGS OPT_FAST=-O0 -f "dv/unit/$test/files.f" --top-module "tb_$test" \
      -Mdir obj -o tb >"$log" 2>&1); then
    echo "NOBUILD $id $file:$line" >"$result"
    rm -rf "$tree"
    return
  fi
  (cd "$tree" && timeout 600 obj/tb >>"$log" 2>&1)
  local rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "SURVIVED $id $file:$line (a wall-clock time-out is no kill)" >"$result"
  elif [ "$rc" -eq 0 ] && grep -q PASS "$log" && ! grep -q FAIL "$log"; then
    echo "SURVIVED $id $file:$line ($test)" >"$result"
  else
    echo "KILLED $id by $test" >"$result"
  fi
  rm -rf "$tree"
}

run() {
  local which=$1 out=$2 jobs=${3:-$(nproc)}
  # The runtime library and the unmutated code of a bench compile alike in every row, and the
  # generated files name their sources by relative paths, so ccache serves them across rows.
  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  fi
  local ids=() rows=()
  mkdir -p "$out"
  out=$(cd "$out" && pwd)
  while IFS=$'\t' read -r id file line pool op old new test ci; do
    case "$id" in '#'* | '') continue ;; esac
    [ "$which" = ci ] && [ "$ci" != yes ] && continue
    if [ -n "${MUTANTS:-}" ] && ! [[ "$id" =~ ^(${MUTANTS})$ ]]; then continue; fi
    ids+=("$id")
    rm -f "$out/$id.result"
    if [ "$test" = waived ]; then
      echo "WAIVED $id (reason in the table)" >"$out/$id.result"
      continue
    fi
    rows+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$op"$'\t'"$old"$'\t'"$test")
  done <"$table"

  # ORDER
  # The first row of each test starts first, longest test first, and the other rows follow in
  # the same order of tests. A mutant changes one unit, so most of the bench's code of a later
  # row comes from ccache, which the first row of its test filled.
  declare -A cost=() first=()
  read_costs cost "$costs"
  local row wave
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id file line op old test <<<"$row"
    wave=2
    [ -n "${first[$test]:-}" ] || { wave=1; first[$test]=$id; }
    echo "$wave"$'\t'"$((${cost[build_$test]:-50} + ${cost[$test]:-10}))"$'\t'"$row"
  done | sort -t$'\t' -k1,1n -k2,2nr -s >"$out/order.tsv"

  # RUNS
  # Each row's wall, user and system seconds go to OUT/time for the cost of the row.
  mkdir -p "$out/time"
  while IFS=$'\t' read -r _ _ id file line op old test; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    timed "$out/time/$id" one "$out" "$id" "$file" "$line" "$op" "$old" "$test" &
  done <"$out/order.tsv"
  wait
  local killed=0 survived=0 unbuilt=0 waived=0
  for id in "${ids[@]}"; do
    local result seconds
    result=$(cat "$out/$id.result" 2>/dev/null || echo "SURVIVED $id (no result)")
    seconds=$(awk '{ printf "%.0f", $2 + $3 }' "$out/time/$id" 2>/dev/null)
    echo "$result${seconds:+ [$seconds cpu s]}"
    case "$result" in
      KILLED* | EQUIVALENT*) killed=$((killed + 1)) ;;
      WAIVED*) waived=$((waived + 1)) ;;
      GONE* | NOBUILD*) unbuilt=$((unbuilt + 1)) ;;
      *) survived=$((survived + 1)) ;;
    esac
  done
  # A row that no longer builds or whose line is gone must leave the table, so it fails here.
  echo "$killed killed or proved equivalent, $survived survived, $waived waived, $unbuilt not built or gone"
  if [ "$waived" -gt 2 ]; then
    echo "more than two waivers"
    unbuilt=$((unbuilt + 1))
  fi
  if [ "${#ids[@]}" -eq 0 ]; then
    echo "no mutant was run"
    unbuilt=1
  fi
  echo "$killed passed, $((survived + unbuilt)) failed"
  [ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ]
}

case "$cmd" in
  draw) draw "${2:-30}" "${3:-1}" "${4:-.}" ;;
  run) run "${2:-all}" "${3:-build/mutants}" "${4:-$(nproc)}" ;;
  *) echo "usage: mutants.sh draw N SEED [RE] | run all|ci OUT [JOBS]"; exit 2 ;;
esac
