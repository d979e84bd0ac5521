rtl/bnh_rxchk_parse.sv
rtl/bnh_rxchk_bitmap.sv
rtl/bnh_rxchk_data.sv
rtl/bnh_rxchk.sv
rtl/bnh_ack_ranges.sv
rtl/bnh_ack_build.sv
rtl/bnh_ack_expand.sv
rtl/bnh_ack_parse.sv
rtl/bnh_ack.sv
rtl/bnh_rxchk_chk.sv
rtl/bnh_ack_chk.sv
