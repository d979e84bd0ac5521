#!/usr/bin/env bash
# Line and branch coverage of the RTL in Verilator over the regression list: dv/coverage/run.sh
# COV_JOBS sets the runs at a time and the C++ build jobs, COV_PLUSARGS adds plusargs to every
# top-level run, COV_MIN sets the line and branch figure the target needs (percent).
set -uo pipefail
cd "$(dirname "$0")/../.."

jobs=${COV_JOBS:-3}
plusargs=${COV_PLUSARGS:-}
out=build/cov
list=dv/tests/regress.list
vlt="dv/coverage/bnh_cov.vlt dv/tb/bnh_tb.vlt"
flags="--main --exe --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique --coverage-line"
mkdir -p "$out/dat" "$out/log"

params_of() {
  case "$1" in
    min) echo "-GBUF_BYTES=65536 -GIRS_DEPTH=8 -GNUM_CLASSES=1" ;;
    default | max) echo "-GBUF_BYTES=2097152 -GIRS_DEPTH=16 -GNUM_CLASSES=4" ;;
    *) return 1 ;;
  esac
}

# BUILDS
# One build per parameter set, shared by every test of that set. The C++ of all builds is compiled
# under one make, so the jobs are shared, at -O0 because the compile takes far longer than the runs
# save at -O1.
verilate_one() {
  local kind="$1" arg="$2" dir="$out/$1-$2" start rc
  start=$(date +%s)
  if [ "$kind" = tb ]; then
    # shellcheck disable=SC2046
    verilator $flags $vlt $(params_of "$arg") --top-module tb_top -f rtl/bnh_sim.f -f dv/tb.f \
      -Mdir "$dir" > "$dir.build.log" 2>&1
  else
    verilator $flags -Wno-BLKSEQ -Wno-WIDTHEXPAND $vlt -GIRS_DEPTH="$arg" --top-module tb_irs \
      -f dv/irs/tb_irs.f -Mdir "$dir" > "$dir.build.log" 2>&1
  fi
  rc=$?
  echo "coverage: verilated $kind $arg in $(($(date +%s) - start)) s$([ $rc -eq 0 ] || echo ", FAILED, see $dir.build.log")"
  return $rc
}

# Top-level tests in the simulator's rows and the IRS testbench; the other rows are not run here
rows=$(grep -vE '^\s*(#|$)' "$list" | awk '$1 ~ /^irs_d/ || ($1 != "reg_offsets" && $5 == "sim")')
builds=$(echo "$rows" | awk '{ if ($1 ~ /^irs_d/) print "irs", substr($1, 6); else print "tb", ($4 == "max" ? "default" : $4) }' | sort -u)
export -f verilate_one params_of
export out flags vlt
rm -f "$out"/dat/*.dat "$out"/log/*.log
start=$(date +%s)
echo "$builds" | xargs -P "$jobs" -L 1 bash -c 'verilate_one "$@"' _ || { echo "coverage: FAILED, a build failed"; exit 1; }
{
  echo "all: $(echo "$builds" | awk '{ printf "%s-%s ", $1, $2 }')"
  echo "$builds" | while read -r kind arg; do
    top=$([ "$kind" = tb ] && echo Vtb_top || echo Vtb_irs)
    printf '%s-%s:\n\t+$(MAKE) -C %s/%s-%s -f %s.mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 > %s/%s-%s.make.log 2>&1\n' \
      "$kind" "$arg" "$PWD/$out" "$kind" "$arg" "$top" "$PWD/$out" "$kind" "$arg"
  done
} > "$out/builds.mk"
make -j "$jobs" -f "$out/builds.mk" all || { echo "coverage: FAILED, a C++ build failed, see $out/*.make.log"; exit 1; }
echo "coverage: builds done in $(($(date +%s) - start)) s"

# RUNS
# Seeds, error rates and builds are the regression list's. A run is counted only if it passes
# or is a listed known issue.
run_one() {
  local name="$1" seed="$2" ber="$3" params="$4" tag log rc start args
  [ "$params" = max ] && params=default
  tag="${name}_${params}_${seed}"
  log="$out/log/$tag.log"
  start=$(date +%s)
  if [[ "$name" == irs_d* ]]; then
    "$out/irs-${name#irs_d}/Vtb_irs" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+coverage+file+"$out/dat/$tag.dat" > "$log" 2>&1
    rc=$?
  else
    args="+TEST=$name +SEED=$seed +CRC_VECTORS=$PWD/dv/tests/cases/crc32_vectors.txt $plusargs"
    [ "$ber" != "-" ] && args="$args +BER=$ber"
    # shellcheck disable=SC2086
    "$out/tb-$params/Vtb_top" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
      +verilator+coverage+file+"$out/dat/$tag.dat" $args > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && ! grep -qE '^PASS ' "$log"; then rc=3; fi
    if grep -E 'Assertion failed|ProcAssertFail' "$log" | grep -vq tb_top; then rc=4; fi
  fi
  if [ $rc -eq 0 ] && grep -qE '^(ERROR|FATAL|%Error)' "$log"; then rc=5; fi
  echo "$tag $rc $(($(date +%s) - start))"
}
export -f run_one
export plusargs
echo "$rows" | xargs -P "$jobs" -L 1 bash -c 'run_one "$1" "$2" "$3" "$4"' _ > "$out/runs.txt"

# REPORT
python3 dv/coverage/report.py "$out" "${COV_MIN:-90}"
