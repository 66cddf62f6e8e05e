#!/usr/bin/env bash
# Builds and runs every test of dv/tests/tests.list in parallel and prints the tally.
# Simulation builds carry line and user coverage (COVERAGE=0 leaves it out); every run
# writes OUT/coverage/NAME.dat for make coverage.
set -u
out=${1:-build/test}
jobs=${2:-$(nproc)}
list=dv/tests/tests.list
known=dv/tests/known_failures.list
costs=dv/tests/costs.tsv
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
# Unit benches run for seconds, so their model code is compiled at -O0, which builds about
# three times faster than the default -Os. The runtime library keeps -Os and comes from ccache.
unit_flags="-MAKEFLAGS OPT_FAST=-O0"
# The two top-level builds are the longest path of the run, so each compiles with half the jobs
# and holds as many slots. The -j 2 above would keep their code in two compile units, so
# --output-groups is given as well.
top_jobs=$((jobs / 2))
[ "$top_jobs" -ge 2 ] || top_jobs=2
top_flags+=" --build-jobs $top_jobs --output-groups $top_jobs"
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

# COSTS
# Measured seconds per build and run, used only to start the longest work first. A name
# missing from the table takes the default of its kind.
declare -A cost=()
source scripts/costs.sh
read_costs cost "$costs"
declare -A default_cost=([unit]=5 [top]=30 [trig]=30 [py]=10 [build_unit]=50 [build_top]=350)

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

# TASKS
# A task is a build or a run, and a run waits for the build of its bench. A unit build holds
# two job slots (Verilator -j 2), a top-level build top_jobs and a run one.
task_key=()
task_step=()
task_after=()
task_weight=()
task_cost=()
declare -A build_task=() build_flist=() build_top=() build_extra=()

add_task() {
  task_key+=("$1")
  task_step+=("$2")
  task_after+=("$3")
  task_weight+=("$4")
  task_cost+=("$5")
}

add_build() {
  local name=$1 weight=$5 fallback=$6
  [ -n "${build_task[$name]:-}" ] && return
  build_task[$name]=${#task_key[@]}
  build_flist[$name]=$2
  build_top[$name]=$3
  build_extra[$name]=$4
  add_task "build_$name" "build $name" -1 "$weight" "${cost[build_$name]:-$fallback}"
}

for i in "${!names[@]}"; do
  rm -f "$out/${names[$i]}.status"
  case "${kinds[$i]}" in
    unit) add_build "${names[$i]}" "dv/unit/${names[$i]}/files.f" "tb_${names[$i]}" "$unit_flags" 2 \
            "${default_cost[build_unit]}" ;;
    top) add_build top_encoder dv/tb/files.f tb_encoder "$top_flags" "$top_jobs" \
           "${default_cost[build_top]}" ;;
    trig) add_build top_trigger dv/tb/files_trigger.f tb_trigger "$top_flags" "$top_jobs" \
            "${default_cost[build_top]}" ;;
  esac
done
for i in "${!names[@]}"; do
  case "${kinds[$i]}" in
    unit) after=${build_task[${names[$i]}]} ;;
    top) after=${build_task[top_encoder]} ;;
    trig) after=${build_task[top_trigger]} ;;
    *) after=-1 ;;
  esac
  add_task "${names[$i]}" "run $i" "$after" 1 "${cost[${names[$i]}]:-${default_cost[${kinds[$i]}]:-30}}"
done

# A build ranks by its own cost plus that of its longest run, so the top-level builds and
# the builds behind long runs start first.
task_rank=("${task_cost[@]}")
for t in "${!task_key[@]}"; do
  after=${task_after[$t]}
  [ "$after" -ge 0 ] || continue
  sum=$((${task_cost[$after]} + ${task_cost[$t]}))
  [ "$sum" -gt "${task_rank[$after]}" ] && task_rank[$after]=$sum
done
order=($(for t in "${!task_key[@]}"; do echo "${task_rank[$t]} $t"; done | sort -k1,1nr -k2,2n | cut -d' ' -f2))

# SCHEDULE
# A task starts when its build is done and its slots are free, or at once when nothing else
# runs. Each task's wall and CPU seconds go to OUT/time for the cost table.
mkdir -p "$out/time"
task_state=()
for t in "${!task_key[@]}"; do task_state[$t]=wait; done
declare -A task_of_pid=()
busy=0
left=${#task_key[@]}
while [ "$left" -gt 0 ]; do
  for t in "${order[@]}"; do
    [ "${task_state[$t]}" = wait ] || continue
    after=${task_after[$t]}
    [ "$after" -lt 0 ] || [ "${task_state[$after]}" = done ] || continue
    weight=${task_weight[$t]}
    [ $((busy + weight)) -le "$jobs" ] || [ "$busy" -eq 0 ] || continue
    (
      set -- ${task_step[$t]}
      if [ "$1" = build ]; then
        timed "$out/time/${task_key[$t]}" build "$2" "${build_flist[$2]}" "${build_top[$2]}" \
          "${build_extra[$2]}"
      else
        timed "$out/time/${task_key[$t]}" run "$2"
      fi
    ) &
    task_of_pid[$!]=$t
    task_state[$t]=go
    busy=$((busy + weight))
  done
  finished=
  wait -n -p finished
  [ -n "$finished" ] || break
  t=${task_of_pid[$finished]}
  unset "task_of_pid[$finished]"
  task_state[$t]=done
  busy=$((busy - ${task_weight[$t]}))
  left=$((left - 1))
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
