#!/usr/bin/env bash
# Runs the transmit store's peer-held list testbench.
#   SIM=verilator BUF_BYTES=65536 SEED=1 dv/harq/run_txbuf.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" BUF_BYTES=2097152 SEED=3 dv/harq/run_txbuf.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-65536}
BUILD=${BUILD:-build/txbuf_harq}
JOBS=${JOBS:-2}

case "$BUF_BYTES" in
  65536 | 131072 | 262144 | 524288 | 1048576 | 2097152) ;;
  *)
    echo "run_txbuf.sh: BUF_BYTES must be a power of two from 64 KiB to 2 MiB" >&2
    exit 2
    ;;
esac

mkdir -p "$BUILD"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_$BUF_BYTES"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -Wno-WIDTHTRUNC -f dv/harq/tb_txbuf_harq.f --top-module tb_txbuf_harq \
      -GBUF_BYTES="$BUF_BYTES" -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_txbuf_harq" +SEED="$SEED"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_txbuf_harq.f --top tb_txbuf_harq --seed "$SEED" \
      -G BUF_BYTES="$BUF_BYTES" +SEED="$SEED"
    ;;
  *)
    echo "run_txbuf.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
