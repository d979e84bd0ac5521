#!/usr/bin/env bash
# Every received Golay word through the word decoder checker, in Verilator: formal/hdr/run_golay_word.sh
set -uo pipefail
cd "$(dirname "$0")/../.."

dir=${BUILD:-build}/golay_word
mkdir -p "$dir"
verilator --binary --assert -Wall -Wno-fatal --top-module tb_golay_word rtl/bnh_golay_enc.sv rtl/bnh_golay_dec.sv \
  formal/hdr/bnh_golay_word_fv.sv formal/hdr/tb_golay_word.sv -Mdir "$dir/obj" -j 2 > "$dir/build.log" 2>&1 ||
  { tail -n 20 "$dir/build.log"; echo "FAIL golay_word: build failed"; exit 1; }
"$dir/obj/Vtb_golay_word" +verilator+seed+1 > "$dir/run.log" 2>&1
rc=$?
cat "$dir/run.log"
if [ $rc -eq 0 ] && grep -q "received words accepted" "$dir/run.log" && ! grep -qE '%Error|Assertion failed' "$dir/run.log"; then
  echo "PASS golay_word"
  exit 0
fi
echo "FAIL golay_word seed 1 (exit $rc)"
exit 1
