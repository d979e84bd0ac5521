rtl/bnh_pkg.sv
rtl/models/fakeregfile_128x64.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_harq_patch.sv
rtl/bnh_harq_patch_chk.sv
