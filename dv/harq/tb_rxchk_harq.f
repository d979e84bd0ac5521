+incdir+dv/tb
rtl/bnh_pkg.sv
rtl/models/fakeregfile_128x64.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_golay_enc.sv
rtl/bnh_golay_dec.sv
rtl/bnh_hdr_crc.sv
rtl/bnh_hdr_enc.sv
rtl/bnh_hdr_dec.sv
rtl/bnh_hdr_dec_chk.sv
rtl/bnh_crc32.sv
rtl/bnh_rxchk_parse.sv
rtl/bnh_rxchk_bitmap.sv
rtl/bnh_rxchk_data.sv
rtl/bnh_rxchk.sv
rtl/bnh_rxchk_chk.sv
dv/harq/tb_rxchk_harq.sv
