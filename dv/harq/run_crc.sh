#!/usr/bin/env bash
# Runs the held-record CRC testbench.
#   SIM=verilator SEED=1 dv/harq/run_crc.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 BUF_BYTES=65536 dv/harq/run_crc.sh
# SIM_CMD takes the file list, top, parameters and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
BUF_BYTES=${BUF_BYTES:-2097152}
RECORDS=${RECORDS:-300}
VEC=${VEC:-dv/tests/cases/harq/crc_s1.vec}
BUILD=${BUILD:-build/harq}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
log="$BUILD/crc_${SIM}_${BUF_BYTES}_s${SEED}.log"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator_crc_$BUF_BYTES"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/harq/tb_harq_crc.f --top-module tb_harq_crc -GBUF_BYTES="$BUF_BYTES" \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_crc" +SEED="$SEED" +RECORDS="$RECORDS" +VEC="$VEC" 2>&1 | tee "$log"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/harq/tb_harq_crc.f --top tb_harq_crc -G BUF_BYTES="$BUF_BYTES" --seed "$SEED" \
      +SEED="$SEED" +RECORDS="$RECORDS" +VEC="$VEC" 2>&1 | tee "$log"
    ;;
  *)
    echo "run_crc.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
# A run passes only on its own PASS line and with no assertion or error message
grep -q '^PASS tb_harq_crc' "$log" && ! grep -qiE 'error|assert|fatal' "$log"
