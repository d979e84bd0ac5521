rtl/bnh_pkg.sv
-f rtl/models.f
rtl/bnh_ram_1r1w.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
rtl/bnh_crc32.sv
rtl/bnh_golay_enc.sv
rtl/bnh_golay_dec.sv
rtl/bnh_hdr_crc.sv
rtl/bnh_hdr_enc.sv
rtl/bnh_hdr_dec.sv
rtl/bnh_hdr_dec_chk.sv
rtl/bnh_hdr_rx.sv
rtl/bnh_hdr_rx_chk.sv
rtl/bnh_burst_fifo.sv
rtl/bnh_burst_intake.sv
rtl/bnh_burst_fsm.sv
rtl/bnh_burst_plan.sv
rtl/bnh_burst_asm.sv
rtl/bnh_burst.sv
rtl/bnh_burst_chk.sv
dv/harq/tb_burst_harq.sv
