#!/usr/bin/env bash
# Runs one top-level test: SIM=sim|verilator TEST=name SEED=n BER=x PARAMS=set (PARAMS_set of the Makefile)
# GATES=1 runs a netlist named by RTL_F. INIT_SEED=n seeds the random start state of the registers
# apart from the test (the test seed by default).
set -u
cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
TEST=${TEST:-smoke}
SEED=${SEED:-1}
INIT_SEED=${INIT_SEED:-$SEED}
BER=${BER:-}
FEC=${FEC:-}
FRAMES=${FRAMES:-}
PARAMS=${PARAMS:-default}
RTL_F=${RTL_F:-rtl/bnh_sim.f}
PLUSARGS=${PLUSARGS:-}
GATES=${GATES:-}
JOBS=${JOBS:-$(nproc)}

# Parameter sets are those of the Makefile
PARAM_SET=$(sed -n "s/^PARAMS_${PARAMS}[[:space:]]*:=[[:space:]]*//p" Makefile)
if [ -z "$PARAM_SET" ]; then
  echo "FAIL $TEST seed $SEED: unknown PARAMS=$PARAMS"
  exit 2
fi
PARAM_ARGS=""
for assignment in $PARAM_SET; do
  PARAM_ARGS="$PARAM_ARGS -G$assignment"
done

if [ ! -f "$RTL_F" ]; then
  echo "FAIL $TEST seed $SEED: $RTL_F missing"
  exit 2
fi

BUILD=build/dv/$SIM-$PARAMS${GATES:+-gates}
mkdir -p "$BUILD"
LOG=$BUILD/$TEST-$SEED${LOG_TAG:-}.log
ARGS="+TEST=$TEST +SEED=$SEED +CRC_VECTORS=$PWD/dv/tests/cases/crc32_vectors.txt $PLUSARGS"
[ -n "$BER" ] && ARGS="$ARGS +BER=$BER"
[ -n "$FEC" ] && ARGS="$ARGS +FEC=$FEC"
[ -n "$FRAMES" ] && ARGS="$ARGS +FRAMES=$FRAMES"

# Every file named by a list, nested lists included
sources() {
  local f line
  for f in "$@"; do
    echo "$f"
    while read -r line; do
      case "$line" in
        -f\ * | -F\ *) sources "${line#* }" ;;
        "" | //* | \#* | +* | -*) ;;
        *) echo "$line" ;;
      esac
    done < "$f"
  done
}

case "$SIM" in
  verilator)
    # One build per parameter set, shared by every test; a failed build is not retried until a
    # source changes. Each generated C++ file is compiled on its own: with -j, Verilator would
    # otherwise join them into one file per job, whose compile takes gigabytes and an hour.
    STAMP=$BUILD/Vtb_top
    FAILED=$BUILD/build.failed
    BUILD_KEY="$RTL_F$PARAM_ARGS"
    exec 9> "$BUILD/.lock"
    flock 9
    if [ -f "$FAILED" ] && [ "$(cat "$BUILD/rtl_list" 2>/dev/null)" = "$BUILD_KEY" ] &&
      [ -z "$(find $(sources "$RTL_F" dv/tb.f) dv/tb dv/tests -newer "$FAILED" \( -name "*.sv*" -o -name "*.vlt" -o -name "*.f" \) 2>/dev/null | head -1)" ]; then
      echo "FAIL $TEST seed $SEED params $PARAMS: build failed earlier, see $BUILD/build.log"
      exit 1
    fi
    if [ ! -x "$STAMP" ] || [ "$(cat "$BUILD/rtl_list" 2>/dev/null)" != "$BUILD_KEY" ] ||
      [ -n "$(find $(sources "$RTL_F" dv/tb.f) dv/tb dv/tests -newer "$STAMP" \( -name "*.sv*" -o -name "*.vlt" -o -name "*.f" \) 2>/dev/null | head -1)" ]; then
      rm -f "$STAMP" "$FAILED"
      echo "$BUILD_KEY" > "$BUILD/rtl_list"
      verilator --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
        $PARAM_ARGS --top-module tb_top dv/tb/bnh_tb.vlt -f "$RTL_F" -f dv/tb.f -Mdir "$BUILD" -j "$JOBS" \
        --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" > "$BUILD/build.log" 2>&1
      if [ $? -ne 0 ] || [ ! -x "$STAMP" ]; then
        touch "$FAILED"
        grep -E '%Error' "$BUILD/build.log" | head -20
        echo "FAIL $TEST seed $SEED params $PARAMS: build failed, see $BUILD/build.log"
        exit 1
      fi
    fi
    flock -u 9
    if [ -n "${BUILD_ONLY:-}" ]; then
      echo "PASS build params $PARAMS ($SIM, $STAMP)"
      exit 0
    fi
    "$STAMP" +verilator+seed+$INIT_SEED +verilator+rand+reset+2 +verilator+error+limit+1000 $ARGS > "$LOG" 2>&1
    RC=$?
    ;;
  sim)
    # The team's simulator, through the wrapper in tools/, from a random start state
    tools/simulate -f "$RTL_F" -f dv/tb.f --top tb_top $PARAM_ARGS --seed "$INIT_SEED" \
      --random-init bnh_top ${GATES:+--gates} $ARGS > "$LOG" 2>&1
    RC=$?
    ;;
  *)
    echo "FAIL $TEST seed $SEED: unknown SIM=$SIM"
    exit 2
    ;;
esac

grep -E '^(GOODPUT|DRR|ACK latency|strict priority|ADAPT|ERRORS)' "$LOG"
SUMMARY=$(grep -E '^(PASS|FAIL) ' "$LOG" | tail -1)
# Design assertion failures: those of the RTL and its bound checkers, whose scope lies in one of the
# two instances (tb_top.u_a, tb_top.u_b). The testbench's own lie elsewhere; a failure line whose
# scope cannot be read counts as the design's.
ASSERTS=$(grep -E 'Assertion failed|ProcAssertFail' "$LOG" | awk '
  match($0, /Assertion failed in [^ :]+/) {
    scope = substr($0, RSTART + 20, RLENGTH - 20)
    if (scope !~ /^(TOP\.)?tb_top\.u_[ab]\./) next
  }
  { count++ }
  END { print count + 0 }')
INIT_NOTE=""
[ "$INIT_SEED" != "$SEED" ] && INIT_NOTE=", start state seed $INIT_SEED"
if [ $RC -eq 0 ] && [ "$ASSERTS" -eq 0 ] && echo "$SUMMARY" | grep -q '^PASS '; then
  echo "$SUMMARY ($SIM$INIT_NOTE, log $LOG)"
  exit 0
fi
grep -E '^ERROR|Assertion failed|ProcAssertFail' "$LOG" | head -10
[ -z "$SUMMARY" ] && SUMMARY="FAIL $TEST seed $SEED: no result line"
echo "$SUMMARY ($SIM$INIT_NOTE, exit $RC, $ASSERTS design assertion failures, log $LOG)" | sed 's/^PASS/FAIL/'
exit 1
