#!/usr/bin/env bash
# Runs a list of top-level tests in parallel: TESTS="smoke ber" SEEDS="1 2" JOBS=n, other settings as run_test.sh
set -u
cd "$(dirname "$0")/../.."

TESTS=${TESTS:-"crc parser regs smoke goodput ber reset_clk cut_burst reset_pclk ack_loss hdr_corrupt sched flush maxframe badframe egress_stall ack_latency expiry frag_lost expiry_held setup_lost byte_bursts lost_preamble adapt_step skip"}
SEEDS=${SEEDS:-1}
JOBS=${JOBS:-$(nproc)}
SIM=${SIM:-verilator}
PARAMS=${PARAMS:-default}
OUT=build/dv/suite-$SIM-$PARAMS
mkdir -p "$OUT"
rm -f "$OUT"/*.result

# One build before the parallel runs
if [ "$SIM" = verilator ]; then
  TEST=crc SEED=1 dv/scripts/run_test.sh > "$OUT/build.result" 2>&1
fi

for test in $TESTS; do
  for seed in $SEEDS; do
    echo "$test $seed"
  done
done | xargs -P "$JOBS" -n 2 sh -c 'TEST=$0 SEED=$1 dv/scripts/run_test.sh > "'"$OUT"'/$0-$1.result" 2>&1' 

PASSED=0
FAILED=0
for test in $TESTS; do
  for seed in $SEEDS; do
    line=$(grep -E '^(PASS|FAIL) ' "$OUT/$test-$seed.result" | tail -1)
    [ -z "$line" ] && line="FAIL $test seed $seed: no result"
    echo "$line"
    case "$line" in
      PASS*) PASSED=$((PASSED + 1)) ;;
      *) FAILED=$((FAILED + 1)) ;;
    esac
  done
done
echo "$PASSED passed, $FAILED failed"
[ "$FAILED" -eq 0 ]
