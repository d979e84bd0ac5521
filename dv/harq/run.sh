#!/usr/bin/env bash
# Runs the HARQ sender's unit testbench.
#   SIM=verilator BUF_BYTES=2097152 IRS_DEPTH=16 SEED=1 dv/harq/run.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" BUF_BYTES=65536 IRS_DEPTH=8 SEED=3 dv/harq/run.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it. STEPS sets the
# number of exchanges (60 by default). Further arguments are plusargs, such as +TRACE.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
BUF_BYTES=${BUF_BYTES:-2097152}
IRS_DEPTH=${IRS_DEPTH:-16}
SEED=${SEED:-1}
STEPS=${STEPS:-60}
BUILD=${BUILD:-build/harq_tx}
JOBS=${JOBS:-2}

case "$IRS_DEPTH" in
  8 | 16) ;;
  *)
    echo "run.sh: IRS_DEPTH must be 8 or 16" >&2
    exit 2
    ;;
esac

case "$BUF_BYTES" in
  65536 | 131072 | 262144 | 524288 | 1048576 | 2097152) ;;
  *)
    echo "run.sh: BUF_BYTES must be a power of two from 64 KiB to 2 MiB" >&2
    exit 2
    ;;
esac

mkdir -p "$BUILD"
params=(-GBUF_BYTES="$BUF_BYTES" -GIRS_DEPTH="$IRS_DEPTH")

case "$SIM" in
  verilator)
    obj="$BUILD/verilator-b$BUF_BYTES-d$IRS_DEPTH"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -Wno-WIDTHTRUNC -f dv/harq/tb_harq_tx.f --top-module tb_harq_tx "${params[@]}" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_tx" +SEED="$SEED" +STEPS="$STEPS" "$@"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_harq_tx.f --top tb_harq_tx "${params[@]}" --seed "$SEED" \
      +SEED="$SEED" +STEPS="$STEPS" "$@"
    ;;
  *)
    echo "run.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
