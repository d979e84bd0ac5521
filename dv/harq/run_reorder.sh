#!/usr/bin/env bash
# Runs the reorder store's HARQ testbench.
#   SIM=verilator BUF_BYTES=65536 SEED=1 dv/harq/run_reorder.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" BUF_BYTES=2097152 SEED=3 dv/harq/run_reorder.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it. IRS_DEPTH is accepted
# with the build and not used.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-65536}
BUILD=${BUILD:-build/harq}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
log="$BUILD/reorder_${SIM}_${BUF_BYTES}_s${SEED}.log"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_reorder_${BUF_BYTES}"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -Wno-WIDTHTRUNC -f dv/harq/tb_reorder_harq.f --top-module tb_reorder_harq \
      -GBUF_BYTES="$BUF_BYTES" -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_reorder_harq" +SEED="$SEED" 2>&1 | tee "$log"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_reorder_harq.f --top tb_reorder_harq -G BUF_BYTES="$BUF_BYTES" \
      --seed "$SEED" +SEED="$SEED" 2>&1 | tee "$log"
    ;;
  *)
    echo "run_reorder.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
grep -q '^PASS tb_reorder_harq' "$log" && ! grep -qiE 'error|assert|fatal' "$log"
