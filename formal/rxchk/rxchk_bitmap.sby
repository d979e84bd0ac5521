# bmc: the word check, bounded at 9 cycles from reset; builder: the retry, bounded at 24 cycles; builder_cover: a refused read granted on its retry
[tasks]
bmc
builder
builder_cover
cover

[options]
bmc: mode bmc
bmc: depth 9
builder: mode bmc
builder: depth 24
builder_cover: mode cover
builder_cover: depth 24
cover: mode cover
cover: depth 8

[engines]
bmc: smtbmc bitwuzla
builder: smtbmc bitwuzla
builder_cover: smtbmc yices
cover: smtbmc yices

[script]
bmc: read_slang -DWORD_CHECK --top bnh_rxchk_bitmap_fv bnh_pkg.sv bnh_ram_1r1w.sv bnh_rxchk_bitmap.sv bnh_rxchk_bitmap_fv.sv
bmc: prep -top bnh_rxchk_bitmap_fv
builder: read_slang --top bnh_ack_build_read_fv bnh_pkg.sv bnh_crc32.sv bnh_ram_1r1w.sv fakeregfile_128x64.sv bnh_ack_ranges.sv bnh_ack_build.sv bnh_ack_build_read_fv.sv
builder: prep -top bnh_ack_build_read_fv
builder_cover: read_slang -DCOVER --top bnh_ack_build_read_fv bnh_pkg.sv bnh_crc32.sv bnh_ram_1r1w.sv fakeregfile_128x64.sv bnh_ack_ranges.sv bnh_ack_build.sv bnh_ack_build_read_fv.sv
builder_cover: prep -top bnh_ack_build_read_fv
cover: read_slang -DCOVER --top bnh_rxchk_bitmap_fv bnh_pkg.sv bnh_ram_1r1w.sv bnh_rxchk_bitmap.sv bnh_rxchk_bitmap_fv.sv
cover: prep -top bnh_rxchk_bitmap_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_ram_1r1w.sv
../../rtl/bnh_rxchk_bitmap.sv
../../rtl/bnh_crc32.sv
../../rtl/models/fakeregfile_128x64.sv
../../rtl/bnh_ack_ranges.sv
../../rtl/bnh_ack_build.sv
bnh_rxchk_bitmap_fv.sv
bnh_ack_build_read_fv.sv
