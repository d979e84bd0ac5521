#!/usr/bin/env bash
# Runs the HARQ replay decoder testbench.
#   SIM=verilator SEED=1 dv/irs/run_replay.sh
#   SIM=tools SIM_CMD="<simulator command from tools/>" SEED=3 dv/irs/run_replay.sh
#   VEC=build/harq/replay_s2.vec dv/irs/run_replay.sh
# SIM_CMD takes the file list, top and plusargs that follow it.
set -euo pipefail

cd "$(dirname "$0")/../.."

SIM=${SIM:-verilator}
SEED=${SEED:-1}
VEC=${VEC:-dv/tests/cases/harq/replay_s1.vec}
BUILD=${BUILD:-build/harq}
JOBS=${JOBS:-2}

mkdir -p "$BUILD"
case "$SIM" in
  verilator)
    obj="$BUILD/verilator"
    verilator --binary --timing --assert -Wall -Wno-fatal -Wno-BLKSEQ -Wno-WIDTHEXPAND \
      -f dv/irs/tb_harq_replay.f --top-module tb_harq_replay \
      -Mdir "$obj" -j "$JOBS" -CFLAGS -O1 >"$obj.build.log" 2>&1 ||
      {
        tail -n 40 "$obj.build.log"
        exit 1
      }
    "$obj/Vtb_harq_replay" +SEED="$SEED" +VEC="$VEC"
    ;;
  tools)
    : "${SIM_CMD:?SIM_CMD must name the simulator command}"
    $SIM_CMD -f dv/irs/tb_harq_replay.f --top tb_harq_replay --seed "$SEED" +SEED="$SEED" +VEC="$VEC"
    ;;
  *)
    echo "run_replay.sh: SIM must be verilator or tools" >&2
    exit 2
    ;;
esac
