rtl/bnh_pkg.sv
rtl/bnh_ram_sp.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
-f rtl/reorder.f
-f rtl/models.f
dv/harq/tb_reorder_harq.sv
