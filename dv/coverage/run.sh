#!/usr/bin/env bash
# Line and branch coverage of the RTL in Verilator over the rows of dv/coverage/tests.list: dv/coverage/run.sh
# COV_JOBS sets the runs at a time and the C++ build jobs, COV_MIN the line and branch figure the
# target needs (percent), COV_LIST another list of rows, COV_REGRESS the regression's folder whose
# cover points are merged with these runs' (build/regress), COV_FORMAL the proofs' (build/formal).
set -uo pipefail
cd "$(dirname "$0")/../.."

jobs=${COV_JOBS:-2}
list=${COV_LIST:-dv/coverage/tests.list}
out=build/cov
vlt="dv/coverage/bnh_cov.vlt dv/tb/bnh_tb.vlt"
flags="--cc --exe --main --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique --coverage-line"
make_opts="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
began=$(date +%s)
mkdir -p "$out/dat" "$out/log"

# Parameter assignments of a Makefile set as -G options
params_of() {
  local set
  set=$(sed -n "s/^PARAMS_$1[[:space:]]*:=[[:space:]]*//p" Makefile)
  [ -n "$set" ] || return 1
  for assignment in $set; do printf -- '-G%s ' "$assignment"; done
}

rows=$(grep -vE '^\s*(#|$)' "$list")
[ -n "$rows" ] || { echo "coverage: FAILED, no rows in $list"; exit 1; }

# BUILDS
# One model per build, shared by its rows: the top-level testbench per parameter set and the
# decoder's testbench per depth. A model is kept while no source is newer and its command is
# the same.
build_one() {
  local kind="$1" arg="$2" dir="$out/$1-$2" top command start rc
  if [ "$kind" = tb ]; then
    top=tb_top
    command="verilator $flags $vlt $(params_of "$arg") --top-module tb_top -f rtl/bnh_sim.f -f dv/tb.f -Mdir $dir"
  else
    top=tb_irs
    command="verilator $flags -Wno-BLKSEQ -Wno-WIDTHEXPAND $vlt -GIRS_DEPTH=$arg --top-module tb_irs -f dv/irs/tb_irs.f -Mdir $dir"
  fi
  if [ -x "$dir/V$top" ] && [ "$(cat "$dir.command" 2>/dev/null)" = "$command" ] &&
    [ -z "$(find rtl dv/tb dv/tests dv/irs dv/coverage formal/reorder -newer "$dir/V$top" -type f \
      \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt' \) 2>/dev/null | head -1)" ]; then
    echo "coverage: model $kind-$arg is up to date"
    return 0
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "$command" > "$dir.command"
  start=$(date +%s)
  $command > "$dir.build.log" 2>&1 &&
    make -C "$dir" -f "V$top.mk" -j "$jobs" $make_opts >> "$dir.build.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || [ ! -x "$dir/V$top" ]; then
    grep -E '%Error|error:' "$dir.build.log" | head -10
    echo "coverage: FAILED, the build of $kind-$arg failed, see $dir.build.log"
    return 1
  fi
  echo "coverage: built $kind-$arg in $(($(date +%s) - start)) s"
}

# The models build side by side, since each front end takes one core
builds=$(echo "$rows" | awk '{ if ($1 ~ /^irs_d/) print "irs", substr($1, 6); else print "tb", $4 }' | sort -u)
pids=()
while read -r kind arg; do
  if [ "$kind" = tb ] && ! params_of "$arg" > /dev/null; then
    echo "coverage: FAILED, unknown parameter set $arg"
    exit 1
  fi
  build_one "$kind" "$arg" &
  pids+=($!)
done <<< "$builds"
built=1
for pid in "${pids[@]}"; do
  wait "$pid" || built=0
done
[ $built -eq 1 ] || exit 1

# RUNS
# A run counts only if it passes or is a listed known issue (the report tells which).
run_one() {
  local name="$1" seed="$2" ber="$3" params="$4" tag log rc start args design
  tag="${name}_${params}_${seed}"
  log="$out/log/$tag.log"
  start=$(date +%s)
  if [[ "$name" == irs_d* ]]; then
    "$out/irs-${name#irs_d}/Vtb_irs" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/dat/$tag.dat" > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && ! grep -q 'tb_irs: PASSED' "$log"; then rc=3; fi
  else
    args="+TEST=$name +SEED=$seed +CRC_VECTORS=$PWD/dv/tests/cases/crc32_vectors.txt"
    [ "$ber" != "-" ] && args="$args +BER=$ber"
    # shellcheck disable=SC2086
    "$out/tb-$params/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
      +verilator+coverage+file+"$out/dat/$tag.dat" $args > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && ! grep -qE '^PASS ' "$log"; then rc=3; fi
    # Design assertions have their scope in one of the two instances, as in the regression runner
    design=$(grep -E 'Assertion failed|ProcAssertFail' "$log" | awk '
      match($0, /Assertion failed in [^ :]+/) {
        scope = substr($0, RSTART + 20, RLENGTH - 20)
        if (scope !~ /^(TOP\.)?tb_top\.u_[ab]\./) next
      }
      { count++ }
      END { print count + 0 }')
    if [ "$design" -ne 0 ]; then rc=4; fi
  fi
  if [ $rc -eq 0 ] && grep -qE '^(ERROR|FATAL|%Error)' "$log"; then rc=5; fi
  echo "$tag $rc $(($(date +%s) - start)) $name $params"
}
export -f run_one
export out
rm -f "$out"/dat/*.dat "$out"/log/*.log "$out"/*.cover "$out/cover_runs.txt"
echo "$rows" | xargs -P "$jobs" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4"' _ > "$out/runs.txt"

# REPORT
python3 dv/coverage/report.py "$out" "${COV_MIN:-90}"
rc=$?

# Cover points of these runs, of the last whole regression (build/regress, or COV_REGRESS) and of
# the last proofs (build/formal, or COV_FORMAL). CI sets COV_REGRESS=later and merges them in a
# step of its own once all have finished.
regress=${COV_REGRESS:-build/regress}
formal=${COV_FORMAL:-build/formal}
if [ "$regress" = later ]; then
  echo "coverage: cover points to be merged with the regression's and the proofs' in a later step"
else
  python3 dv/coverage/points.py merge "$out" "$regress" "$formal" || rc=1
fi
times > "$out/times"
echo "coverage: $(($(date +%s) - began)) s, $(tail -n 1 "$out/times" | sed 's/m/ /g; s/s//g' |
  awk '{ printf "%d", $1 * 60 + $2 + $3 * 60 + $4 }') CPU seconds of builds and runs"
exit $rc
