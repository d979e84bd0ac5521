rtl/bnh_rs_pkg.sv
rtl/bnh_rs_enc_lane.sv
rtl/bnh_irs_enc.sv
rtl/bnh_rs_syndrome.sv
rtl/bnh_rs_bm.sv
rtl/bnh_rs_root_count.sv
rtl/bnh_rs_chien_forney.sv
rtl/bnh_irs_dec_pack.sv
rtl/bnh_irs_dec_keep.sv
rtl/bnh_irs_dec.sv
rtl/bnh_irs_enc_chk.sv
rtl/bnh_irs_dec_chk.sv
