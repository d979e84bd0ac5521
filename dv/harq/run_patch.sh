#!/usr/bin/env bash
# Runs the HARQ patch mapper testbench.
#   SIM=verilator SEED=1 dv/harq/run_patch.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 BUF_BYTES=65536 IRS_DEPTH=8 dv/harq/run_patch.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-2097152}
IRS_DEPTH=${IRS_DEPTH:-16}
BURSTS=${BURSTS:-40}
BUILD=${BUILD:-build/harq}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
log="$BUILD/patch_${SIM}_${BUF_BYTES}_${IRS_DEPTH}_s${SEED}.log"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_patch_${BUF_BYTES}_$IRS_DEPTH"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/harq/tb_harq_patch.f --top-module tb_harq_patch -GBUF_BYTES="$BUF_BYTES" -GIRS_DEPTH="$IRS_DEPTH" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_patch" +SEED="$SEED" +BURSTS="$BURSTS" 2>&1 | tee "$log"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_harq_patch.f --top tb_harq_patch -G BUF_BYTES="$BUF_BYTES" -G IRS_DEPTH="$IRS_DEPTH" --seed "$SEED" \
      +SEED="$SEED" +BURSTS="$BURSTS" 2>&1 | tee "$log"
    ;;
  *)
    echo "run_patch.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
# A run passes only on its own PASS line and with no assertion or error message
grep -q '^PASS tb_harq_patch' "$log" && ! grep -qiE 'error|assert|fatal' "$log"
