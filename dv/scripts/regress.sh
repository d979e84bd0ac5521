#!/usr/bin/env bash
# Runs one test, or the regression list side by side, and fails on any failure not listed as a known issue.
# Usage: dv/scripts/regress.sh TEST SEED BER PARAMS    (JOBS=n sets the runs at a time; without
# TEST, a PARAMS name runs only the rows of that set; LIST=full runs the full list instead of CI's)
set -uo pipefail
cd "$(dirname "$0")/../.."

test_name="${1:-}"
seed="${2:-1}"
ber="${3:-}"
[ -z "$ber" ] && ber="-"
params="${4:-}"
case "${LIST:-}" in
  "" | ci) list=${REGRESS_LIST:-dv/tests/regress.list} ;;
  full) list=dv/tests/regress_full.list ;;
  *)
    echo "regression: unknown LIST=$LIST (ci or full)"
    exit 2
    ;;
esac
known=doc/known_issues.rst
# shellcheck source=dv/scripts/unit_bench.sh
. dv/scripts/unit_bench.sh
jobs="${JOBS:-$(nproc)}"
out=build/regress
mkdir -p "$out"

# One run; writes its log and a result file holding the exit code
run_one() {
  local name="$1" s="$2" b="$3" p="$4" sim="$5"
  local tag="${name}_${p}_${s}_${sim}"
  local log="$out/$tag.log"
  local start rc base
  start=$(date +%s)
  base=$(baseline_of "$name" "$s" "$b" "$p" "$sim")
  [ "$b" = "-" ] && b=""
  if [ -n "$base" ]; then
    # The same run has passed as a planted-fault baseline, on a copy of this tree within a cycle
    # cap, so its log stands for this row
    { cat "$base/base.log"; echo "PASS $name seed $s params $p: the planted-fault baseline's run ($base)"; } > "$log"
    if is_toplevel "$name"; then
      mkdir -p "build/dv/$sim-$p"
      cp "$base/build/dv/$sim-$p/$name-$s.log" "build/dv/$sim-$p/$name-$s.log"
    fi
  elif [ "$name" = verilator_build ]; then
    # The shared Verilator model of one parameter set, built before its tests start
    SIM=verilator BUILD_ONLY=1 JOBS=2 PARAMS="$p" dv/scripts/run_test.sh > "$log" 2>&1
  elif [ "$name" = reg_offsets ]; then
    # The testbench's register offsets against the C register header
    python3 dv/scripts/check_reg_offsets.py > "$log" 2>&1 && echo "PASS reg_offsets" >> "$log"
  elif [ "$name" = golay_word ]; then
    # Every received word through the Golay word decoder, in Verilator
    BUILD="$out" formal/hdr/run_golay_word.sh > "$log" 2>&1
  elif [[ "$name" == irs_d* ]]; then
    # The decoder's own testbench: irs_d8 or irs_d16
    if [ "$sim" = verilator ]; then
      SIM=verilator IRS_DEPTH="${name#irs_d}" SEED="$s" BUILD="$out" dv/irs/run.sh > "$log" 2>&1
    else
      SIM=tools SIM_CMD=tools/simulate IRS_DEPTH="${name#irs_d}" SEED="$s" dv/irs/run.sh > "$log" 2>&1
    fi
  elif [ -n "$(unit_bench "$name")" ]; then
    # A HARQ unit's own testbench, at the buffer size and depth of the row's build
    local sizes bench
    bench=$(unit_bench "$name")
    sizes=$(unit_bench_sizes "$p")
    if [ "$sim" = verilator ]; then
      env $sizes SIM=verilator SEED="$s" BUILD="$out/$name-$p" "$bench" > "$log" 2>&1
    else
      env $sizes SIM=tools SIM_CMD=tools/simulate SEED="$s" "$bench" > "$log" 2>&1
    fi
  else
    # A name may carry plusargs (adapt_goodput+FEC=0), which also tag the test's log
    local plus="${name#"${name%%+*}"}"
    SIM="$sim" TEST="${name%%+*}" SEED="$s" BER="$b" PARAMS="$p" PLUSARGS="$plus" LOG_TAG="${plus//[+=]/-}" \
      dv/scripts/run_test.sh > "$log" 2>&1
  fi
  rc=$?
  if [ $rc -eq 0 ] && ! tail -n 5 "$log" | grep -q "PASS"; then
    rc=3
  fi
  # A passing top-level test leaves the counts of its cover points, and fails without them
  rm -f "$out/$tag.cover"
  if [ $rc -eq 0 ] && is_toplevel "$name"; then
    local plus_tag="${name#"${name%%+*}"}"
    python3 dv/coverage/points.py report "build/dv/$sim-$p/${name%%+*}-$s${plus_tag//[+=]/-}.log" "$out/$tag.cover" \
      >> "$log" 2>&1 || rc=6
  fi
  # Wall seconds, then the CPU seconds of everything the run started
  times > "$out/$tag.times"
  echo "$rc $(( $(date +%s) - start )) $(tail -n 1 "$out/$tag.times" | sed 's/m/ /g; s/s//g' |
    awk '{ printf "%d", $1 * 60 + $2 + $3 * 60 + $4 }')" > "$out/$tag.result"
}
is_toplevel() {
  [[ "$1" != verilator_build && "$1" != reg_offsets && "$1" != golay_word && "$1" != irs_d* &&
     -z "$(unit_bench "$1")" ]]
}

# Folder of a planted-fault baseline that ran this row in the simulator and passed since the whole
# regression began: the runs of dv/mutants/tests.tsv with the same test, seed, error rate and build
baseline_of() {
  local name="$1" s="$2" b="$3" p="$4" sim="$5" cycles dir
  [ -n "${REUSE_BASELINES:-}" ] && [ "$sim" = sim ] && [ -f "$out/began" ] || return 0
  while read -r cycles; do
    dir="${MUT_OUT:-$PWD/build/mut}/base-$name-$s-$p-$cycles"
    if [ -s "$dir/seconds" ] && [ "$dir/seconds" -nt "$out/began" ] && grep -q PASS "$dir/base.log"; then
      echo "$dir"
      return 0
    fi
  done < <(awk -F'\t' -v n="$name" -v s="$s" -v b="$b" -v p="$p" \
    '$2 == n && $3 == s && $4 == b && $5 == p { print $6 }' dv/mutants/tests.tsv 2> /dev/null | sort -u)
}
export -f run_one is_toplevel baseline_of unit_bench unit_bench_sizes
export out

# Known failing tests: lines "- ``name`` ..." of the known-issues list's "Failing tests" section.
# A line that names builds, simulators or seeds as ``PARAMS=set``, ``SIM=name`` or ``SEED=n`` covers
# only those runs. A line that names error kinds as ``ERRORS=kind`` (several joined by "; ") covers
# only a run that ended on the test's own result line, with exit 1 and no assertion failure, whose
# every error is of one of those kinds as the test's error summary counts them.
is_known() {
  local name="$1" p="$2" sim="$3" s="$4" log="$5" line kinds
  while read -r line; do
    names_other "$line" PARAMS "$p" && continue
    names_other "$line" SIM "$sim" && continue
    names_other "$line" SEED "$s" && continue
    if [[ "$line" == *'``ERRORS='* ]]; then
      kinds=$(echo "$line" | sed -n 's/.*``ERRORS=\([^`]*\)``.*/\1/p')
      [ -n "$kinds" ] && only_errors_of "$log" "$name" "$s" "$kinds" || continue
    fi
    return 0
  done < <(awk -v section="Failing tests" -f dv/scripts/known_section.awk "$known" 2>/dev/null |
    grep -E "^- \`\`$1\`\`")
  return 1
}
names_other() {
  echo "$1" | grep -q "$2=" && ! echo "$1" | grep -q "$2=$3\b"
}

# A failed run's log ends on the test's result line with exit 1 and no design assertion failure,
# the test's own log (a path that rows differing only in error rate share) still holds that
# result line and has no assertion failure of any scope, and its error summary counts all its
# errors, each of the given kinds
only_errors_of() {
  local log="$1" name="${2%%+*}" s="$3" kinds="$4" last test_log
  last=$(tail -n 1 "$log" 2> /dev/null)
  [[ "$last" =~ ^FAIL\ "$name"\ seed\ "$s"\ params\ [^\ ]+\ cycles\ [0-9]+\ errors\ ([0-9]+)\ \([a-z]+,\ exit\ 1,\ 0\ design\ assertion\ failures,\ log\ ([^\ ]+)\)$ ]] ||
    return 1
  test_log="${BASH_REMATCH[2]}"
  [ -f "$test_log" ] || return 1
  awk -v kinds="$kinds" -v errors="${BASH_REMATCH[1]}" -v head="FAIL $name seed $s " '
    BEGIN { n = split(kinds, list, "; "); for (i = 1; i <= n; i++) excused[list[i]] = 1 }
    /^ERRORS [0-9]+ x / {
      kind = $0
      sub(/^ERRORS [0-9]+ x /, "", kind)
      if (!(kind in excused)) other++
      counted += $2
    }
    /Assertion failed|ProcAssertFail/ { other++ }
    index($0, head) == 1 { result = $0 }
    END {
      exit !(result ~ (" errors " errors "$") && counted == errors && counted > 0 && other == 0)
    }' "$test_log"
}

if [ -n "$test_name" ]; then
  params="${params:-default}"
  run_one "$test_name" "$seed" "$ber" "$params" "${SIM:-sim}"
  tag="${test_name}_${params}_${seed}_${SIM:-sim}"
  tail -n 5 "$out/$tag.log"
  read -r rc took _ < "$out/$tag.result"
  exit "$rc"
fi

began=$(date +%s)
entries=$(grep -vE '^\s*(#|$)' "$list" | awk -v p="$params" 'p == "" || $4 == p')
if [ -z "$entries" ]; then
  echo "regression: no rows for params $params"
  exit 1
fi

# Longest runs first, by the time each took last (a run not seen before counts as long)
by_time() {
  local name s b p sim took rc
  while read -r name s b p sim; do
    took=100000
    [ -f "$out/${name}_${p}_${s}_${sim}.result" ] && read -r rc took _ < "$out/${name}_${p}_${s}_${sim}.result"
    echo "$took $name $s $b $p $sim"
  done | sort -s -k1,1nr | cut -d' ' -f2-
}

# Verilator models first, then the simulator's runs, then the Verilator runs, so that no run waits
# for a model while others could go
builds=$(echo "$entries" | while read -r name _ _ p sim; do
  [ "$sim" = verilator ] && is_toplevel "$name" && echo "$p"
done | sort -u | awk '{ print "verilator_build 1 - " $1 " verilator" }')
order=$( { [ -n "$builds" ] && echo "$builds"; echo "$entries" | awk '$5 != "verilator"' | by_time;
  echo "$entries" | awk '$5 == "verilator"' | by_time; } )
rm -f "$out"/*.result "$out"/*.cover "$out/cover_runs.txt"
touch "$out/began"
echo "$order" | REUSE_BASELINES=1 xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

fail=0
total=0
cpu=0
while read -r name s b p sim; do
  [ -n "$name" ] || continue
  total=$((total + 1))
  tag="${name}_${p}_${s}_${sim}"
  rc=9
  took=0
  used=0
  [ -f "$out/$tag.result" ] && read -r rc took used < "$out/$tag.result"
  cpu=$((cpu + ${used:-0}))
  if [ "$rc" -eq 0 ]; then
    printf 'PASS  %-14s seed=%-3s ber=%-6s params=%-8s %-9s %4ss\n' "$name" "$s" "$b" "$p" "$sim" "$took"
  elif is_known "$name" "$p" "$sim" "$s" "$out/$tag.log"; then
    printf 'KNOWN %-14s seed=%-3s ber=%-6s params=%-8s %-9s %4ss (listed known issue)\n' "$name" "$s" "$b" "$p" "$sim" "$took"
  else
    printf 'FAIL  %-14s seed=%-3s ber=%-6s params=%-8s %-9s %4ss rc=%s\n' "$name" "$s" "$b" "$p" "$sim" "$took" "$rc"
    tail -n 20 "$out/$tag.log"
    fail=$((fail + 1))
  fi
done <<< "$( { [ -n "$builds" ] && echo "$builds"; echo "$entries"; } )"

# Cover points of the passing top-level tests. The list of their runs is written for the whole
# regression alone, since the coverage target merges it as the regression's.
while read -r name s b p sim; do
  tag="${name}_${p}_${s}_${sim}"
  [ -f "$out/$tag.cover" ] && echo "$tag"
done <<< "$entries" > "$out/cover_runs.tmp"
python3 dv/coverage/points.py merge --report --list cover_runs.tmp "$out"
if [ -z "$params" ]; then
  mv "$out/cover_runs.tmp" "$out/cover_runs.txt"
else
  rm -f "$out/cover_runs.tmp"
fi

echo "regression: $total run, $fail unexpected failures, $(( $(date +%s) - began )) s, $cpu CPU seconds"
[ "$fail" -eq 0 ]
