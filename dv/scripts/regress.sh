#!/usr/bin/env bash
# Runs one test, or the regression list, and fails on any failure not listed as a known issue.
# Usage: dv/scripts/regress.sh TEST SEED BER PARAMS
set -uo pipefail
cd "$(dirname "$0")/../.."

test_name="${1:-}"
seed="${2:-1}"
ber="${3:-0}"
params="${4:-default}"
list=dv/tests/regress.list
known=doc/known_issues.rst
mkdir -p build/regress

run_one() {
  local name="$1" s="$2" b="$3" p="$4" sim="$5"
  local log="build/regress/${name}_${p}_${s}_${sim}.log"
  if [[ "$name" == irs_d* ]]; then
    # The decoder's own testbench: irs_d8 or irs_d16
    if [ "$sim" = verilator ]; then
      SIM=verilator IRS_DEPTH="${name#irs_d}" SEED="$s" BUILD=build/regress dv/irs/run.sh > "$log" 2>&1
    else
      SIM=tools SIM_CMD=tools/simulate IRS_DEPTH="${name#irs_d}" SEED="$s" dv/irs/run.sh > "$log" 2>&1
    fi
  else
    SIM="$sim" dv/scripts/run_test.sh "$name" "$s" "$b" "$p" > "$log" 2>&1
  fi
  local rc=$?
  if [ $rc -eq 0 ] && ! tail -n 5 "$log" | grep -q "PASS"; then
    rc=3
  fi
  echo "$rc"
}

# Known failing tests: lines "- ``name`` ..." of the known-issues list
is_known() {
  grep -qE "^- \`\`$1\`\`" "$known" 2>/dev/null
}

if [ -n "$test_name" ]; then
  rc=$(run_one "$test_name" "$seed" "$ber" "$params" "${SIM:-sim}")
  tail -n 5 "build/regress/${test_name}_${params}_${seed}_${SIM:-sim}.log"
  exit "$rc"
fi

fail=0
total=0
while read -r name s b p sim; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  total=$((total + 1))
  start=$(date +%s)
  rc=$(run_one "$name" "$s" "$b" "$p" "$sim")
  took=$(( $(date +%s) - start ))
  if [ "$rc" -eq 0 ]; then
    printf 'PASS  %-20s seed=%-4s ber=%-6s params=%-8s %-9s %ss\n' "$name" "$s" "$b" "$p" "$sim" "$took"
  elif is_known "$name"; then
    printf 'KNOWN %-20s seed=%-4s ber=%-6s params=%-8s %-9s %ss (listed known issue)\n' "$name" "$s" "$b" "$p" "$sim" "$took"
  else
    printf 'FAIL  %-20s seed=%-4s ber=%-6s params=%-8s %-9s %ss rc=%s\n' "$name" "$s" "$b" "$p" "$sim" "$took" "$rc"
    tail -n 20 "build/regress/${name}_${p}_${s}_${sim}.log"
    fail=$((fail + 1))
  fi
done < "$list"

echo "regression: $total run, $fail unexpected failures"
[ "$fail" -eq 0 ]
