rtl/bnh_txbuf_free.sv
rtl/bnh_txbuf_fetch.sv
rtl/bnh_txbuf_state.sv
rtl/bnh_txbuf_scan.sv
rtl/bnh_txbuf_walk.sv
rtl/bnh_txbuf_rtx.sv
rtl/bnh_txbuf.sv
rtl/bnh_txbuf_chk.sv
