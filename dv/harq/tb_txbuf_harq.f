rtl/bnh_pkg.sv
-f rtl/models.f
rtl/bnh_ram_sp.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_ram_banked.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
-f rtl/txbuf.f
dv/harq/tb_txbuf_harq.sv
