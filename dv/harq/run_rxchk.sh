#!/usr/bin/env bash
# Runs the receive check's HARQ testbench.
#   SIM=verilator SEED=1 dv/harq/run_rxchk.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 BUF_BYTES=65536 IRS_DEPTH=8 dv/harq/run_rxchk.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-2097152}
IRS_DEPTH=${IRS_DEPTH:-16}
BUILD=${BUILD:-build/harq}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
log="$BUILD/rxchk_${SIM}_${BUF_BYTES}_${IRS_DEPTH}_s${SEED}.log"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_rxchk_${BUF_BYTES}_$IRS_DEPTH"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/harq/tb_rxchk_harq.f --top-module tb_rxchk_harq -GBUF_BYTES="$BUF_BYTES" -GIRS_DEPTH="$IRS_DEPTH" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_rxchk_harq" +SEED="$SEED" 2>&1 | tee "$log"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_rxchk_harq.f --top tb_rxchk_harq -G BUF_BYTES="$BUF_BYTES" -G IRS_DEPTH="$IRS_DEPTH" --seed "$SEED" \
      +SEED="$SEED" 2>&1 | tee "$log"
    ;;
  *)
    echo "run_rxchk.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
# A run passes only on its own PASS line and with no assertion or error message
grep -q '^PASS tb_rxchk_harq' "$log" && ! grep -qiE 'error|assert|fatal' "$log"
