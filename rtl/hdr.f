rtl/bnh_golay_enc.sv
rtl/bnh_golay_dec.sv
rtl/bnh_hdr_crc.sv
rtl/bnh_hdr_enc.sv
rtl/bnh_hdr_dec.sv
rtl/bnh_hdr_rx.sv
rtl/bnh_la.sv
rtl/bnh_hdr_dec_chk.sv
rtl/bnh_hdr_rx_chk.sv
rtl/bnh_la_chk.sv
