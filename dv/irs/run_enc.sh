#!/usr/bin/env bash
# Runs the testbench of the IRS encoder's redundancy values.
#   SIM=verilator IRS_DEPTH=16 SEED=1 dv/irs/run_enc.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" IRS_DEPTH=8 SEED=3 dv/irs/run_enc.sh
# SIM_CMD takes the file list, top, parameter and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
IRS_DEPTH=${IRS_DEPTH:-16}
SEED=${SEED:-1}
BUILD=${BUILD:-build/irs}
JOBS=${JOBS:-$(nproc)}

case "$IRS_DEPTH" in
  8 | 16) ;;
  *)
    echo "run_enc.sh: IRS_DEPTH must be 8 or 16" >&2
    exit 2
    ;;
esac

mkdir -p "$BUILD"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator-enc-d$IRS_DEPTH"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/irs/tb_irs_enc.f --top-module tb_irs_enc -GIRS_DEPTH="$IRS_DEPTH" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_irs_enc" +SEED="$SEED"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/irs/tb_irs_enc.f --top tb_irs_enc -GIRS_DEPTH="$IRS_DEPTH" --seed "$SEED" +SEED="$SEED"
    ;;
  *)
    echo "run_enc.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
