#!/usr/bin/env bash
# Runs mutants of dv/mutants/mutants.tsv, each on its own copy: dv/mutants/run.sh [--record] [--ci | ID ...]
# --ci takes every row. It fails on a row that is not killed, not proved equivalent and not waived in
# dv/mutants/waivers.tsv nor listed as open in doc/known_issues.rst (an entry of its "Open planted
# faults" section starting with the row's id), on more than two waivers, and when fewer than MUT_LIVE_MIN (30) rows still
# have their line. A row recorded as line-gone counts as gone only while its line is missing.
# dv/mutants/tests.tsv gives the runs of a row (test, seed, error rate, build, cycle cap), tried in
# order until one fails; a row without one runs its table test at every regression entry. A survivor
# with a proof dv/mutants/equiv/ID.sby or ID.ys counts as equivalent once the proof passes.
# A row's test may be a unit testbench of the regression list (harq_kept, harq_tx, ...), which runs
# at the buffer size and depth of the run's build under its own cycle watchdog (cycles is then -).
# --record writes each result into the table's status column.
set -uo pipefail
cd "$(dirname "$0")/../.."
# shellcheck source=dv/scripts/unit_bench.sh
. dv/scripts/unit_bench.sh

top=$PWD
out=${MUT_OUT:-$top/build/mut}
jobs=${JOBS:-2}
mkdir -p "$out"

record=0
ci=0
ids=()
for arg in "$@"; do
  case "$arg" in
    --record) record=1 ;;
    --ci) ci=1 ;;
    *) ids+=("$arg") ;;
  esac
done

field() {
  python3 dv/mutants/mutants.py field "$1" "$2"
}

if [ "$ci" -eq 1 ]; then
  read -r -a ids <<< "$(python3 dv/mutants/mutants.py ids)"
fi
if [ "${#ids[@]}" -eq 0 ]; then
  echo "mutants: no row selected" >&2
  exit 2
fi

# COPY OF THE TREE THAT A TEST READS
# The file lists name rtl/... relative to the tree, so in the copy they resolve to the copy's RTL.
make_copy() {
  local root="$1"
  rm -rf "$root"
  mkdir -p "$root/doc"
  cp -r rtl dv tools formal Makefile "$root/"
  cp doc/known_issues.rst "$root/doc/" 2> /dev/null || true
  if grep -rlE "^(-[fF] )?/" "$root"/rtl/*.f "$root"/dv/*.f "$root"/dv/irs/*.f "$root"/dv/harq/*.f 2> /dev/null | grep -q .; then
    echo "mutants: a file list names an absolute path, the copy would not be used" >&2
    return 1
  fi
}

# Runs of one row, one a line as "test seed ber params cycles"
runs_of() {
  local id="$1" test found
  found=$(awk -F'\t' -v i="$id" '$1 == i { print $2, $3, $4, $5, $6 }' dv/mutants/tests.tsv)
  if [ -n "$found" ]; then
    echo "$found"
    return
  fi
  test=$(field "$id" test)
  found=$(awk -v n="$test" '$1 == n { print n, $2, $3, $4, "-" }' dv/tests/regress.list)
  if [ -n "$found" ]; then echo "$found"; else echo "$test 1 - default -"; fi
}

# Name of a run, for its copy and logs
run_key() {
  echo "$1-$2-$4-$5"
}

# One test entry in a copy; prints pass, killed, no-build, timeout or error, and leaves the log
run_entry() {
  local root="$1" name="$2" seed="$3" ber="$4" params="$5" cycles="$6" limit="$7" log="$8" rc plus=""
  [ "$ber" = - ] && ber=""
  [ "$cycles" = - ] || plus="+MAX_CYCLES=$cycles"
  if [ "$name" = golay_word ]; then
    (cd "$root" && BUILD=build timeout "$limit" formal/hdr/run_golay_word.sh) > "$log" 2>&1
    rc=$?
  elif [[ "$name" == irs_d* ]]; then
    (cd "$root" && SIM=tools SIM_CMD=tools/simulate IRS_DEPTH="${name#irs_d}" SEED="$seed" \
      timeout "$limit" dv/irs/run.sh) > "$log" 2>&1
    rc=$?
  elif [ -n "$(unit_bench "$name")" ]; then
    if [ "$cycles" != - ]; then
      echo "mutants: $name is a unit testbench with its own watchdog, its cycle cap must be -" > "$log"
      echo error
      return
    fi
    (cd "$root" && env $(unit_bench_sizes "$params") SIM=tools SIM_CMD=tools/simulate SEED="$seed" \
      timeout "$limit" "$(unit_bench "$name")") > "$log" 2>&1
    rc=$?
  else
    (cd "$root" && SIM=sim TEST="$name" SEED="$seed" BER="$ber" PARAMS="$params" RTL_F=rtl/bnh_sim.f \
      PLUSARGS="$plus" timeout "$limit" dv/scripts/run_test.sh) > "$log" 2>&1
    rc=$?
    cat "$root/build/dv/sim-$params/$name-$seed.log" >> "$log" 2> /dev/null
  fi
  if [ "$rc" -eq 124 ]; then
    echo timeout
  elif [ "$rc" -eq 0 ] && grep -qE "PASS" "$log" && ! grep -qE '^(ERROR|FATAL): ' "$log"; then
    echo pass
  elif grep -qE '^(ERROR|FATAL): ' "$log"; then
    echo killed
  elif grep -qE '^FAIL [a-z_0-9]+ seed [0-9]+' "$log" && ! grep -q 'no result line\|build failed' "$log"; then
    echo killed
  elif grep -qE '^[^ ]+:[0-9]+(:[0-9]+)?: error: ' "$log"; then
    echo no-build
  else
    echo error
  fi
}

# Baseline of one run on an unchanged copy: it must pass there before a mutant runs it
baseline() {
  local key="$1" root="$out/base-$1" start verdict name seed ber params cycles
  read -r name seed ber params cycles <<< "$2"
  make_copy "$root" || return 1
  start=$(date +%s)
  verdict=$(run_entry "$root" "$name" "$seed" "$ber" "$params" "$cycles" 3600 "$root/base.log")
  if [ "$verdict" != pass ]; then
    echo "baseline $key: $verdict, see $root/base.log"
    return 1
  fi
  echo "$(($(date +%s) - start))" > "$root/seconds"
}

# One mutant: copy, apply, then its runs in order until one fails
run_mutant() {
  local id="$1" root="$out/$1" limit verdict detail key name seed ber params cycles
  make_copy "$root" || { echo "$id error copy"; return; }
  if ! python3 dv/mutants/mutants.py apply "$id" "$root" > "$root/apply.log" 2>&1; then
    echo "$id line-gone $(cat "$root/apply.log")"
    return
  fi
  if [ "$(diff -r rtl "$root/rtl" | grep -c '^[<>]')" -ne 2 ]; then
    echo "$id error the copy differs in more than one line"
    return
  fi
  detail=""
  verdict=pass
  while read -r name seed ber params cycles; do
    key=$(run_key "$name" "$seed" "$ber" "$params" "$cycles")
    if [ ! -s "$out/base-$key/seconds" ]; then
      verdict=pending
      detail="baseline $key does not pass"
      continue
    fi
    limit=$((10 * $(cat "$out/base-$key/seconds") + 120))
    verdict=$(run_entry "$root" "$name" "$seed" "$ber" "$params" "$cycles" "$limit" "$root/$key.log")
    detail="$name seed $seed $params"
    [ "$cycles" = - ] || detail="$detail within $cycles cycles"
    [ "$verdict" = pass ] || break
  done < <(runs_of "$id")
  if [ "$verdict" = pass ] && { [ -f "dv/mutants/equiv/$id.sby" ] || [ -f "dv/mutants/equiv/$id.ys" ]; }; then
    verdict=$(equiv_proof "$id" "$root")
    detail="proof $(ls dv/mutants/equiv/"$id".{sby,ys} 2> /dev/null | head -n 1) after $detail"
  fi
  [ "$verdict" = pass ] && verdict=survived
  echo "$id $verdict $detail"
}

# Equivalence proof of a survivor: the unchanged RTL against the mutant copy, whose module is
# renamed with _mutant. ID.sby is a SymbiYosys proof over a wrapper; ID.ys is a Yosys script that
# matches the registers of the two modules by name and must end with every one proven. Other
# files named ID.* (a blacklist of names not to match) go with the proof. Prints
# equivalent, or pass when the proof fails or does not run.
equiv_proof() {
  local id="$1" root="$2" dir="$out/$1/equiv" file name proof steps
  proof=dv/mutants/equiv/$id.sby
  [ -f "$proof" ] || proof=dv/mutants/equiv/$id.ys
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/mutant"
  cp dv/mutants/equiv/*.sv formal/common/bnh_fv_step.v dv/mutants/equiv/"$id".* "$dir/"
  for file in $(grep -oE '(^|[ ])gold/[A-Za-z0-9_.]+' "$proof" | sed 's|.*gold/||' | sort -u); do
    cp "rtl/$file" "$dir/gold/"
  done
  for file in $(grep -oE '(^|[ ])mutant/[A-Za-z0-9_.]+' "$proof" | sed 's|.*mutant/||' | sort -u); do
    name=${file%_mutant.sv}
    sed "s/^module $name\b/module ${name}_mutant/" "$root/rtl/$name.sv" > "$dir/mutant/$file"
  done
  if [ "${proof##*.}" = sby ]; then
    if (cd "$dir" && timeout 1800 sby -f "$id.sby") > "$dir/sby.log" 2>&1 && grep -q "DONE (PASS" "$dir/sby.log"; then
      echo equivalent
      return
    fi
  elif steps=$(grep -c '^equiv_status -assert' "$proof") && [ "$steps" -gt 0 ] &&
    (cd "$dir" && timeout 1800 yosys -q -l yosys.log "$id.ys") > "$dir/yosys.out" 2>&1 &&
    [ "$(grep -c 'Equivalence successfully proven' "$dir/yosys.log")" -eq "$steps" ]; then
    echo equivalent
    return
  fi
  echo pass
}

# BASELINES, side by side; a baseline that passes leaves its seconds
declare -A runs=()
for id in "${ids[@]}"; do
  [[ "$(field "$id" status)" == line-gone* ]] && continue
  while read -r name seed ber params cycles; do
    runs[$(run_key "$name" "$seed" "$ber" "$params" "$cycles")]="$name $seed $ber $params $cycles"
  done < <(runs_of "$id")
done
export -f make_copy runs_of run_key run_entry baseline run_mutant equiv_proof field unit_bench unit_bench_sizes
export out top
for key in "${!runs[@]}"; do
  echo "$key ${runs[$key]}"
done | xargs -r -P "$jobs" -L 1 bash -c 'baseline "$0" "$*"'
for key in "${!runs[@]}"; do
  if [ -f "$out/base-$key/seconds" ]; then
    echo "baseline $key: pass in $(cat "$out/base-$key/seconds") s"
  fi
done

# MUTANTS
results=$out/results.tsv
: > "$results"
printf '%s\n' "${ids[@]}" | xargs -r -P "$jobs" -n 1 bash -c 'run_mutant "$0"' >> "$results"

# RESULTS
fail=0
live=0
open=0
while read -r id verdict detail; do
  waiver=$(awk -F'\t' -v i="$id" '$1 == i { print $2 }' dv/mutants/waivers.tsv 2> /dev/null)
  line="$id $verdict $detail"
  if [ "$verdict" = line-gone ] && [[ "$(field "$id" status)" == line-gone* ]]; then
    line="$line (recorded as gone)"
  else
    live=$((live + 1))
    if [ "$verdict" != killed ] && [ "$verdict" != equivalent ]; then
      if [ "$verdict" = survived ] && [ -n "$waiver" ]; then
        line="$line (waived: $waiver)"
      elif [ "$verdict" = survived ] && awk -v section="Open planted faults" -f dv/scripts/known_section.awk \
        doc/known_issues.rst 2> /dev/null | grep -q "^- \`\`$id\`\`"; then
        # A survivor still open, listed as a known issue like a failing test; not a waiver
        line="$line (open, listed in doc/known_issues.rst)"
        open=$((open + 1))
      else
        fail=$((fail + 1))
      fi
    fi
  fi
  echo "$line"
  if [ "$record" -eq 1 ]; then
    status="$verdict"
    [ -n "$detail" ] && status="$verdict: $detail"
    python3 dv/mutants/mutants.py status "$id" "$status"
  fi
done < <(sort -V "$results")

waived=$(grep -cv '^#' dv/mutants/waivers.tsv)
echo "mutants: ${#ids[@]} rows, $live with their line, $(grep -c ' killed ' "$results") killed," \
  "$(grep -c ' equivalent ' "$results") equivalent, $open open and listed, $fail neither killed nor waived nor listed," \
  "$waived waived in all"
if [ "$waived" -gt 2 ]; then
  echo "mutants: at most two survivors may be waived" >&2
  fail=$((fail + 1))
fi
if [ "$ci" -eq 1 ] && [ "$live" -lt "${MUT_LIVE_MIN:-30}" ]; then
  echo "mutants: $live rows have their line, ${MUT_LIVE_MIN:-30} needed; dv/mutants/draw.sh --add draws more" >&2
  fail=$((fail + 1))
fi
[ "$fail" -eq 0 ]
