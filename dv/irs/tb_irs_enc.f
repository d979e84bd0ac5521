rtl/bnh_pkg.sv
rtl/bnh_rs_pkg.sv
rtl/bnh_rs_enc_lane.sv
rtl/bnh_irs_enc.sv
rtl/bnh_irs_enc_chk.sv
dv/irs/tb_irs_enc.sv
