# Unit testbench rows of the regression list, sourced by dv/scripts/regress.sh and dv/mutants/run.sh

# Run script of a unit testbench row, empty for any other name
unit_bench() {
  case "$1" in
    harq_tx) echo dv/harq/run.sh ;;
    harq_crc) echo dv/harq/run_crc.sh ;;
    harq_kept) echo dv/harq/run_kept.sh ;;
    harq_patch) echo dv/harq/run_patch.sh ;;
    rxchk_harq) echo dv/harq/run_rxchk.sh ;;
    harq_rx) echo dv/harq/run_rx.sh ;;
    txbuf_harq) echo dv/harq/run_txbuf.sh ;;
    harq_rx_req) echo dv/harq/run_rx_req.sh ;;
    burst_harq) echo dv/harq/run_burst.sh ;;
    reorder_harq) echo dv/harq/run_reorder.sh ;;
    harq_replay) echo dv/irs/run_replay.sh ;;
    irs_enc) echo dv/irs/run_enc.sh ;;
  esac
}

# Buffer size and depth of a build (min, default, ...) as NAME=VALUE words for env, from the Makefile
# of the tree in the current folder
unit_bench_sizes() {
  sed -n "s/^PARAMS_$1 *:= *//p" Makefile | tr ' ' '\n' | grep -E '^(BUF_BYTES|IRS_DEPTH)='
}
