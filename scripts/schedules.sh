#!/usr/bin/env bash
# Solves the scheduled test cases again and compares them with the committed images.
# A multi-worker CP-SAT run does not repeat bit for bit, so a fresh image must reach the
# committed II and egress time and reproduce the reference latents, not equal the file.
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
  elif ! diff <(grep '^reg \|^link ' "$out/$name.cfg") <(grep '^reg \|^link ' "dv/tests/cases/$name.cfg") >/dev/null; then
    echo "schedules: $name reaches another II, egress time or link setting than the committed image"
    status=1
  elif ! python3 dv/mapper/rp_arraysim.py "$out/$name.cfg" --net dv/tests/cases/refnet.net \
      --frames 16 --seed 7 >"$out/$name.sim.txt"; then
    echo "schedules: $name does not reproduce the reference latents"
    status=1
  else
    echo "schedules: $name reaches the committed egress time and reproduces the reference"
  fi
done
exit $status
