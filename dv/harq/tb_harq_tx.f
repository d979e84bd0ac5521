rtl/bnh_pkg.sv
-f rtl/models.f
rtl/bnh_ram_sp.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
rtl/bnh_golay_enc.sv
rtl/bnh_hdr_crc.sv
rtl/bnh_hdr_enc.sv
rtl/bnh_crc32.sv
-f rtl/harq_tx.f
dv/harq/tb_harq_tx.sv
