rtl/bnh_pkg.sv
rtl/models/fakeregfile_128x64.sv
rtl/bnh_ram_1r1w.sv
-f rtl/irs.f
dv/irs/tb_irs.sv
