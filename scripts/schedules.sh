#!/usr/bin/env bash
# Solves the scheduled test cases again and compares them with the committed images.
set -euo pipefail
out=${1:-build/schedules}
mkdir -p "$out"
status=0
for name in $(python3 -c 'import sys; sys.path.insert(0, "dv/mapper"); import gen_cases; print(" ".join(gen_cases.SOLVED_CASES))'); do
  if ! python3 - "$name" "$out/$name.cfg" <<'PY'
import sys
sys.path.insert(0, "dv/mapper")
import gen_cases
name, path = sys.argv[1], sys.argv[2]
entry = next(case for case in gen_cases.CASE_LIST if case[0] == name)
_, cfg_text, program = gen_cases.case_texts(*entry)
open(path, "w").write(cfg_text)
print(f"{name}: {program.summary()}")
PY
  then
    echo "schedules: $name did not map"
    status=1
  elif ! cmp -s "$out/$name.cfg" "dv/tests/cases/$name.cfg"; then
    echo "schedules: $name differs from the committed image"
    status=1
  else
    echo "schedules: $name matches the committed image"
  fi
done
exit $status
