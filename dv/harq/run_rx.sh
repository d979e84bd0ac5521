#!/usr/bin/env bash
# Runs the HARQ receiver's unit testbench.
#   SIM=verilator SEED=1 dv/harq/run_rx.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 dv/harq/run_rx.sh
#   BUF_BYTES=2097152 IRS_DEPTH=16 dv/harq/run_rx.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it. Further arguments are
# plusargs, such as +TRACE for the replay events of the rate runs.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
VEC=${VEC:-dv/tests/cases/harq/replay_s1.vec}
BUF_BYTES=${BUF_BYTES:-65536}
IRS_DEPTH=${IRS_DEPTH:-8}
BUILD=${BUILD:-build/harq_rx}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_${BUF_BYTES}_${IRS_DEPTH}"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/harq/tb_harq_rx.f --top-module tb_harq_rx \
      -GBUF_BYTES="$BUF_BYTES" -GIRS_DEPTH="$IRS_DEPTH" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_rx" +SEED="$SEED" +VEC="$VEC" "$@"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_harq_rx.f --top tb_harq_rx --seed "$SEED" \
      -G BUF_BYTES="$BUF_BYTES" -G IRS_DEPTH="$IRS_DEPTH" +SEED="$SEED" +VEC="$VEC" "$@"
    ;;
  *)
    echo "run_rx.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
