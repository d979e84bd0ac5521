#!/usr/bin/env bash
# Runs the testbench of the HARQ request section.
#   SIM=verilator SEED=1 dv/harq/run_rx_req.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 dv/harq/run_rx_req.sh
#   BUF_BYTES=2097152 IRS_DEPTH=16 dv/harq/run_rx_req.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it. BURSTS sets the number
# of random bursts.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-65536}
IRS_DEPTH=${IRS_DEPTH:-8}
BUILD=${BUILD:-build/harq_rx_req}
JOBS=${JOBS:-2}
BURSTS=${BURSTS:-}
plus=()
[ -n "$BURSTS" ] && plus=(+BURSTS="$BURSTS")

mkdir -p "$BUILD"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_${BUF_BYTES}_${IRS_DEPTH}"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/harq/tb_harq_rx_req.f --top-module tb_harq_rx_req \
      -GBUF_BYTES="$BUF_BYTES" -GIRS_DEPTH="$IRS_DEPTH" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_rx_req" +SEED="$SEED" "${plus[@]}"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_harq_rx_req.f --top tb_harq_rx_req --seed "$SEED" \
      -G BUF_BYTES="$BUF_BYTES" -G IRS_DEPTH="$IRS_DEPTH" +SEED="$SEED" "${plus[@]}"
    ;;
  *)
    echo "run_rx_req.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
