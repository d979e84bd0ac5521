#!/usr/bin/env bash
# Runs the burst unit's HARQ testbench, with the header front end's field rules.
#   SIM=verilator BUF_BYTES=2097152 SEED=1 dv/harq/run_burst.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" BUF_BYTES=65536 SEED=3 dv/harq/run_burst.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it. IRS_DEPTH is accepted
# for the regression's rows and not used. Further arguments are plusargs.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
BUF_BYTES=${BUF_BYTES:-2097152}
SEED=${SEED:-1}
BUILD=${BUILD:-build/burst_harq}
JOBS=${JOBS:-2}

case "$BUF_BYTES" in
  65536 | 131072 | 262144 | 524288 | 1048576 | 2097152) ;;
  *)
    echo "run_burst.sh: BUF_BYTES must be a power of two from 64 KiB to 2 MiB" >&2
    exit 2
    ;;
esac

mkdir -p "$BUILD"
params=(-GBUF_BYTES="$BUF_BYTES")

case "$SIM" in
  verilator)
    obj="$BUILD/verilator-b$BUF_BYTES"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -Wno-WIDTHTRUNC -f dv/harq/tb_burst_harq.f --top-module tb_burst_harq "${params[@]}" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_burst_harq" +SEED="$SEED" "$@"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_burst_harq.f --top tb_burst_harq "${params[@]}" --seed "$SEED" \
      +SEED="$SEED" "$@"
    ;;
  *)
    echo "run_burst.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
