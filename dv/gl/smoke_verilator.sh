#!/usr/bin/env bash
# Smoke test of the top-level testbench in Verilator, with the netlist as instance A and the RTL as B.
# Usage: GL_LIBERTY="CELLS.lib ..." GL_MACROS="MACRO ..." dv/gl/smoke_verilator.sh SEED "PARAM=value ..." [plusargs]
set -u
cd "$(dirname "$0")/../.."

SEED=${1:-1}
PARAM_SET=${2:-}
PLUSARGS=${3:-}
GL_DIR=build/gl
MDIR=$GL_DIR/verilator
JOBS=${GL_VERILATOR_JOBS:-3}
LOG=$GL_DIR/smoke-verilator-$SEED.log
mkdir -p "$MDIR"

fail() {
  echo "FAIL smoke seed $SEED (Verilator, gates): $1" | tee -a "$LOG"
  exit 1
}

# Figures of one /usr/bin/time -v report: peak resident MB and CPU seconds
peak_mb() { awk -F': ' '/Maximum resident set size/ { printf "%d", $2 / 1024 }' "$1"; }
cpu_s() { awk -F': ' '/User time|System time/ { s += $2 } END { printf "%d", s }' "$1"; }

: > "$LOG"
[ -f $GL_DIR/bnh_top_gates.v ] || fail "no netlist $GL_DIR/bnh_top_gates.v"
[ -f $GL_DIR/bnh_top_rtl.sv ] || fail "no renamed RTL top $GL_DIR/bnh_top_rtl.sv"
command -v /usr/bin/time > /dev/null || fail "/usr/bin/time missing"

# NETLIST AS ASSIGNS
# Verilator's front end passed 12 GB on the netlist with the kit's cell models, and Yosys ran out of
# memory flattening it, so each cell is written out as its Liberty function, one line at a time.
FLAT=$GL_DIR/bnh_top_gates_flat.v
[ -n "${GL_LIBERTY:-}" ] || fail "GL_LIBERTY names no Liberty file"
if [ ! -s "$FLAT" ] || [ "$GL_DIR/bnh_top_gates.v" -nt "$FLAT" ] || [ dv/gl/flatten_cells.py -nt "$FLAT" ]; then
  rm -f "$FLAT"
  python3 dv/gl/flatten_cells.py $(printf -- ' --liberty %s' $GL_LIBERTY) $(printf -- ' --keep %s' ${GL_MACROS:-}) \
    $GL_DIR/bnh_top_gates.v "$FLAT.tmp" > $GL_DIR/flatten.log 2>&1 ||
    { cat $GL_DIR/flatten.log; fail "flatten_cells.py failed"; }
  mv "$FLAT.tmp" "$FLAT"
fi
cat $GL_DIR/flatten.log >> "$LOG"

# FILE LISTS
# Verilator takes no defparam across tops, so instance B gets GATES=0 in a copy of tb_top.
perl -0pe 's/(\.NUM_CLASSES\(NUM_CLASSES\))(\s*\)\s*u_b\s*\()/$1,\n      .GATES      (0)$2/' \
  dv/tb/tb_top.sv > $GL_DIR/tb_top_gl.sv.tmp
[ "$(grep -c '\.GATES' $GL_DIR/tb_top_gl.sv.tmp)" -eq 1 ] || fail "instance B of tb_top not found"
# Replaced only when it changes, so that an unchanged testbench keeps the model
cmp -s $GL_DIR/tb_top_gl.sv.tmp $GL_DIR/tb_top_gl.sv || mv $GL_DIR/tb_top_gl.sv.tmp $GL_DIR/tb_top_gl.sv
rm -f $GL_DIR/tb_top_gl.sv.tmp
grep -q "^$FLAT\$" dv/gl/bnh_gl_ab.f || fail "$FLAT not in dv/gl/bnh_gl_ab.f"
sed "s#^dv/tb/tb_top\.sv\$#$GL_DIR/tb_top_gl.sv#" dv/tb.f > $GL_DIR/verilator_tb.f
grep -q "^$GL_DIR/tb_top_gl.sv\$" $GL_DIR/verilator_tb.f || fail "tb_top not in dv/tb.f"

PARAM_ARGS=""
for assignment in $PARAM_SET; do
  PARAM_ARGS="$PARAM_ARGS -G$assignment"
done

# BUILD
# Options and waivers are those of the RTL testbench build (dv/scripts/run_test.sh). The front end
# and the C++ compile are timed apart to give the peak memory of each.
BIN=$MDIR/Vtb_top
SOURCES="$FLAT $GL_DIR/bnh_top_rtl.sv $GL_DIR/tb_top_gl.sv dv/gl dv/tb dv/tests rtl formal/reorder"
if [ ! -x "$BIN" ] || [ -n "$(find $SOURCES -newer "$BIN" \( -name '*.sv*' -o -name '*.v' -o -name '*.vlt' -o -name '*.f' \) | head -1)" ]; then
  rm -f "$BIN"
  /usr/bin/time -v -o $MDIR/frontend.time \
    verilator --main --exe --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
    $PARAM_ARGS --top-module tb_top dv/tb/bnh_tb.vlt dv/gl/bnh_gl.vlt -f dv/gl/bnh_gl_ab.f \
    -f $GL_DIR/verilator_tb.f -Mdir $MDIR --output-groups 0 --output-split-cfuncs 20000 \
    > $MDIR/frontend.log 2>&1 || { grep -E '%Error' $MDIR/frontend.log | head -20; fail "Verilator front end failed, see $MDIR/frontend.log"; }
  /usr/bin/time -v -o $MDIR/compile.time \
    make -C $MDIR -f Vtb_top.mk -j "$JOBS" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
    > $MDIR/compile.log 2>&1 || { grep -E 'error' $MDIR/compile.log | head -20; fail "C++ compile failed, see $MDIR/compile.log"; }
  [ -x "$BIN" ] || fail "no model $BIN after the build"
fi
BUILD_FIGURES="front end $(cpu_s $MDIR/frontend.time) s CPU, peak $(peak_mb $MDIR/frontend.time) MB; C++ at -j$JOBS $(cpu_s $MDIR/compile.time) s CPU, peak $(peak_mb $MDIR/compile.time) MB"

# RUN
/usr/bin/time -v -o $MDIR/run.time "$BIN" +verilator+seed+$SEED +verilator+rand+reset+2 +verilator+error+limit+1000 \
  +TEST=smoke +SEED=$SEED +CRC_VECTORS=$PWD/dv/tests/cases/crc32_vectors.txt $PLUSARGS >> "$LOG" 2>&1
RC=$?

# Design assertion failures, counted as dv/scripts/run_test.sh does for Verilator's messages
# ("Assertion failed in TOP.tb_top.u_b...."): a scope in instance A or B, or none that can be read
ASSERTS=$(grep -E 'Assertion failed|ProcAssertFail' "$LOG" | awk '
  match($0, /Assertion failed in [^ :]+/) {
    scope = substr($0, RSTART + 20, RLENGTH - 20)
    if (scope !~ /^(TOP\.)?tb_top\.u_[ab]\./) next
  }
  { count++ }
  END { print count + 0 }')
SUMMARY=$(grep -E '^(PASS|FAIL) ' "$LOG" | tail -1)
CYCLES=$(echo "$SUMMARY" | sed -n 's/.* cycles \([0-9]*\).*/\1/p')
{
  echo "gl build: $BUILD_FIGURES"
  echo "gl run: cycles ${CYCLES:-unknown}, $(cpu_s $MDIR/run.time) s CPU, peak $(peak_mb $MDIR/run.time) MB, exit $RC, $ASSERTS design assertion failures"
} | tee -a "$LOG"
grep -E '^ERROR|Assertion failed|ProcAssertFail' "$LOG" | head -10
if [ $RC -eq 0 ] && [ "$ASSERTS" -eq 0 ] && echo "$SUMMARY" | grep -q '^PASS smoke '; then
  echo "$SUMMARY (Verilator, gates, log $LOG)"
  exit 0
fi
[ -z "$SUMMARY" ] && SUMMARY="FAIL smoke seed $SEED: no result line"
echo "$SUMMARY (Verilator, gates, exit $RC, $ASSERTS design assertion failures, log $LOG)" | sed 's/^PASS/FAIL/'
exit 1
