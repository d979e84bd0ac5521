rtl/bnh_pkg.sv
rtl/bnh_rst_sync.sv
rtl/bnh_sync_bit.sv
rtl/bnh_sync_rst.sv
rtl/bnh_sync_pulse.sv
rtl/bnh_ram_sp.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_ram_banked.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
rtl/bnh_csr_apb.sv
rtl/bnh_csr.sv
rtl/bnh_csr_chk.sv
-f rtl/irs.f
-f rtl/hdr.f
-f rtl/ingress.f
-f rtl/txbuf.f
-f rtl/burst.f
-f rtl/rxack.f
-f rtl/reorder.f
-f rtl/harq.f
rtl/bnh_top.sv
