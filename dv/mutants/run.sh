#!/usr/bin/env bash
# Runs mutants of dv/mutants/mutants.tsv, each on its own copy: dv/mutants/run.sh [--record] [--ci | ID ...]
# --ci takes the rows whose unit is listed in dv/mutants/enabled and fails on any row that is not killed
# and not waived in dv/mutants/waivers.tsv. A survivor with a proof dv/mutants/equiv/ID.sby counts as
# equivalent once the proof passes. dv/mutants/tests.tsv adds tests that run after a row's own test.
# --record writes each result into the table's status column.
set -uo pipefail
cd "$(dirname "$0")/../.."

top=$PWD
out=${MUT_OUT:-$top/build/mut}
jobs=${JOBS:-4}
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
  enabled=$(grep -v '^#' dv/mutants/enabled | tr '\n' ' ')
  for id in $(python3 dv/mutants/mutants.py ids); do
    case " $enabled " in *" $(field "$id" unit) "*) ids+=("$id") ;; esac
  done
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
  cp -r rtl dv tools formal "$root/"
  cp doc/known_issues.rst "$root/doc/" 2> /dev/null || true
  if grep -rlE "^(-[fF] )?/" "$root"/rtl/*.f "$root"/dv/*.f "$root"/dv/irs/*.f 2> /dev/null | grep -q .; then
    echo "mutants: a file list names an absolute path, the copy would not be used" >&2
    return 1
  fi
}

# Entries of one test in the regression list, else seed 1 at default sizes
entries() {
  local name="$1" found
  found=$(awk -v n="$name" '$1 == n { print $2, $3, $4 }' dv/tests/regress.list)
  if [ -n "$found" ]; then echo "$found"; else echo "1 0 default"; fi
}

# One test entry in a copy; prints pass, killed, no-build, timeout or error, and leaves the log
run_entry() {
  local root="$1" name="$2" seed="$3" ber="$4" params="$5" limit="$6" log="$7" rc
  if [ "$name" = golay_word ]; then
    (cd "$root" && BUILD=build timeout "$limit" formal/hdr/run_golay_word.sh) > "$log" 2>&1
    rc=$?
  elif [[ "$name" == irs_d* ]]; then
    (cd "$root" && SIM=tools SIM_CMD=tools/simulate IRS_DEPTH="${name#irs_d}" SEED="$seed" \
      timeout "$limit" dv/irs/run.sh) > "$log" 2>&1
    rc=$?
  else
    (cd "$root" && SIM=sim TEST="$name" SEED="$seed" BER="$ber" PARAMS="$params" RTL_F=rtl/bnh_sim.f \
      timeout "$limit" dv/scripts/run_test.sh) > "$log" 2>&1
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

# Baseline of one test on an unchanged copy: an entry must pass there before a mutant runs it, and
# a test counts only if at least one of its entries passes
baseline() {
  local name="$1" root="$out/base-$1" start verdict seed ber params
  make_copy "$root" || return 1
  start=$(date +%s)
  : > "$root/passing"
  while read -r seed ber params; do
    verdict=$(run_entry "$root" "$name" "$seed" "$ber" "$params" 3600 "$root/base-$seed.log")
    if [ "$verdict" = pass ]; then
      echo "$seed $ber $params" >> "$root/passing"
    else
      echo "baseline $name seed $seed: $verdict, see $root/base-$seed.log; that entry is left out"
    fi
  done < <(entries "$name")
  [ -s "$root/passing" ] || return 1
  echo "$(($(date +%s) - start))" > "$root/seconds"
}

# Tests of a row: the table's own, then those added for it in dv/mutants/tests.tsv
tests_of() {
  field "$1" test
  awk -F'\t' -v i="$1" '$1 == i { print $2 }' dv/mutants/tests.tsv 2> /dev/null
}

# One mutant: copy, apply, run every entry of its tests until one fails
run_mutant() {
  local id="$1" root="$out/$1" limit verdict seed ber params detail test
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
  for test in $(tests_of "$id"); do
    [ -s "$out/base-$test/passing" ] || continue
    limit=$((10 * $(cat "$out/base-$test/seconds") + 120))
    while read -r seed ber params; do
      verdict=$(run_entry "$root" "$test" "$seed" "$ber" "$params" "$limit" "$root/$test-$seed.log")
      detail="$test seed $seed"
      [ "$verdict" = pass ] || break
    done < "$out/base-$test/passing"
    [ "$verdict" = pass ] || break
  done
  if [ "$verdict" = pass ] && [ -f "dv/mutants/equiv/$id.sby" ]; then
    verdict=$(equiv_proof "$id" "$root")
    detail="proof dv/mutants/equiv/$id.sby"
  fi
  [ "$verdict" = pass ] && verdict=survived
  echo "$id $verdict $detail"
}

# Equivalence proof of a survivor: the unchanged RTL against the mutant copy, whose module is
# renamed with _mutant. Prints equivalent, or pass when the proof fails or does not run.
equiv_proof() {
  local id="$1" root="$2" dir="$out/$1/equiv" file name
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/mutant"
  cp dv/mutants/equiv/*.sv formal/common/bnh_fv_step.v "dv/mutants/equiv/$id.sby" "$dir/"
  for file in $(sed -n 's|^gold/||p' "dv/mutants/equiv/$id.sby"); do
    cp "rtl/$file" "$dir/gold/"
  done
  for file in $(sed -n 's|^mutant/||p' "dv/mutants/equiv/$id.sby"); do
    name=${file%_mutant.sv}
    sed "s/^module $name\b/module ${name}_mutant/" "$root/rtl/$name.sv" > "$dir/mutant/$file"
  done
  if (cd "$dir" && timeout 1800 sby -f "$id.sby") > "$dir/sby.log" 2>&1 && grep -q "DONE (PASS" "$dir/sby.log"; then
    echo equivalent
  else
    echo pass
  fi
}

# BASELINES, side by side; a baseline that passes leaves its seconds
declare -A tests=()
for id in "${ids[@]}"; do
  for name in $(tests_of "$id"); do
    tests[$name]=1
  done
done
export -f make_copy entries run_entry baseline run_mutant equiv_proof field tests_of
export out top
printf '%s\n' "${!tests[@]}" | xargs -r -P "$jobs" -n 1 bash -c 'baseline "$0"'
declare -A base_ok=()
for name in "${!tests[@]}"; do
  if [ -f "$out/base-$name/seconds" ]; then
    base_ok[$name]=1
    echo "baseline $name: pass in $(cat "$out/base-$name/seconds") s"
  fi
done

# MUTANTS
results=$out/results.tsv
: > "$results"
for id in "${ids[@]}"; do
  test=$(field "$id" test)
  if [ -n "${base_ok[$test]:-}" ]; then
    echo "$id"
  else
    echo "$id pending baseline $test does not pass" >> "$results"
  fi
done | xargs -r -P "$jobs" -n 1 bash -c 'run_mutant "$0"' >> "$results"

# RESULTS
fail=0
while read -r id verdict detail; do
  waiver=$(awk -F'\t' -v i="$id" '$1 == i { print $2 }' dv/mutants/waivers.tsv 2> /dev/null)
  line="$id $verdict $detail"
  if [ "$verdict" != killed ] && [ "$verdict" != equivalent ]; then
    if [ "$verdict" = survived ] && [ -n "$waiver" ]; then
      line="$line (waived: $waiver)"
    else
      fail=$((fail + 1))
    fi
  fi
  echo "$line"
  if [ "$record" -eq 1 ]; then
    status="$verdict"
    [ -n "$detail" ] && status="$verdict: $detail"
    python3 dv/mutants/mutants.py status "$id" "$status"
  fi
done < <(sort "$results")

echo "mutants: ${#ids[@]} run, $(grep -c ' killed ' "$results") killed, $fail not killed or waived"
[ "$fail" -eq 0 ]
