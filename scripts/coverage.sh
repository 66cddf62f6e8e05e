#!/usr/bin/env bash
# Merges the coverage databases of make test per variant and reports them against the targets.
set -uo pipefail
tests=${1:-build/test}
out=${2:-build/coverage}
jobs=${3:-$(nproc)}
list=dv/tests/tests.list
known=dv/tests/known_failures.list
mkdir -p "$out"

for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool not found"; exit 1; }
done

# The databases come from make test; run it first when there are none.
if ! compgen -G "$tests/coverage/*.dat" >/dev/null; then
  bash scripts/run_tests.sh "$tests" "$jobs" || true
fi

# DATABASES
unit=()
encoder=()
trigger=()
status=0
while read -r kind name _; do
  case "$kind" in
    unit | top | trig) ;;
    *) continue ;;
  esac
  dat="$tests/coverage/$name.dat"
  if [ "$(cat "$tests/$name.status" 2>/dev/null)" != pass ] || [ ! -s "$dat" ]; then
    if grep -qE "^$name( |$)" "$known"; then
      echo "coverage: $name is a known failure and is not merged"
    else
      echo "coverage: no database from a passing run of $name"
      status=1
    fi
    continue
  fi
  case "$kind" in
    unit) unit+=("$dat") ;;
    top) encoder+=("$dat") ;;
    trig) trigger+=("$dat") ;;
  esac
done <"$list"

# MERGE AND REPORT
# Unit tests count for both variants, because every unit they test is in both or in one alone.
for variant in encoder trigger; do
  if [ "$variant" = encoder ]; then
    set -- "${unit[@]}" "${encoder[@]}"
  else
    set -- "${unit[@]}" "${trigger[@]}"
  fi
  rm -f "$out/$variant.dat" "$out/$variant.info" "$out/$variant.txt"
  rm -rf "$out/annotated_$variant"
  if ! verilator_coverage --write "$out/$variant.dat" "$@" >"$out/$variant.log" 2>&1 ||
      ! verilator_coverage --write-info "$out/$variant.info" "$out/$variant.dat" >>"$out/$variant.log" 2>&1 ||
      ! verilator_coverage --annotate "$out/annotated_$variant" "$out/$variant.dat" >>"$out/$variant.log" 2>&1; then
    echo "coverage: verilator_coverage failed on $variant (see $out/$variant.log)"
    status=1
    continue
  fi
  python3 scripts/coverage_report.py --variant "$variant" --bench "tb_$variant" --info "$out/$variant.info" \
    --dat "$out/$variant.dat" --lists rtl/core.f "rtl/$variant.f" >"$out/$variant.txt" 2>&1
  report=$?
  cat "$out/$variant.txt"
  # A missed target listed in the known issues is reported and does not fail the target.
  if [ "$report" -eq 2 ] && grep -qE "^coverage_$variant( |$)" "$known"; then
    echo "KNOWN coverage_$variant (target missed, listed in the known issues)"
  elif [ "$report" -ne 0 ]; then
    status=1
  fi
  grep -qE "^$variant: lines " "$out/$variant.txt" || status=1
done

[ "$status" -eq 0 ] && echo "coverage: targets met" || echo "coverage: FAILED"
exit "$status"
