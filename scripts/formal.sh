#!/usr/bin/env bash
# Runs the SymbiYosys tasks of dv/formal and fails unless every task ends in PASS.
set -u
out=${1:-build/formal}
jobs=${2:-$(nproc)}
limit=${FORMAL_TIMEOUT:-600}
sby_file=dv/formal/rp_formal.sby
# Longest first, so that a long task does not run alone at the end
tasks=(array array_cover seq_cover seq tmr tmr_bank)
mkdir -p "$out"

for tool in sby yosys yices-smt2; do
  command -v "$tool" >/dev/null || { echo "formal: $tool not found"; echo "0 passed, ${#tasks[@]} failed"; exit 1; }
done

# TASKS
run_task() {
  local task=$1
  local start=$SECONDS
  # Each task gets a folder of its own, because sby keeps one status database per prefix and
  # tasks that open a shared one at the same moment can fail with a disk I/O error.
  mkdir -p "$out/$task"
  timeout "$limit" sby -f --prefix "$out/$task/rp_formal" "$sby_file" "$task" >"$out/$task.log" 2>&1
  echo $((SECONDS - start)) >"$out/$task.seconds"
}

for task in "${tasks[@]}"; do
  rm -f "$out/$task.log" "$out/$task.seconds"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_task "$task" &
done
wait

# RESULTS
# The last DONE line of a task gives its status, and anything but PASS is a failure.
passed=0
failed=0
for task in "${tasks[@]}"; do
  status=$(grep -o 'DONE ([A-Z]*' "$out/$task.log" 2>/dev/null | tail -1 | sed 's/DONE (//')
  seconds=$(cat "$out/$task.seconds" 2>/dev/null || echo "?")
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    echo "formal $task: PASS (${seconds} s)"
  else
    failed=$((failed + 1))
    echo "formal $task: ${status:-NO RESULT} (${seconds} s, see $out/$task.log)"
    grep -E "failed assertion|failed cover|ERROR" "$out/$task.log" | head -5
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
