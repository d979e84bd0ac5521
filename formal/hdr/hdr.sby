[tasks]
encoder
header
cover

[options]
encoder: mode prove
encoder: depth 4
header: mode prove
header: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
encoder: read_slang -DFORMAL -DHDR_SPLIT --top bnh_hdr_code_fv bnh_pkg.sv bnh_golay_enc.sv bnh_hdr_crc.sv bnh_hdr_enc.sv bnh_golay_dec.sv bnh_hdr_dec.sv bnh_hdr_code_fv.sv
~encoder: read_slang -DFORMAL -DHDR_SPLIT -DWORD_CONTRACT --top bnh_hdr_code_fv bnh_pkg.sv bnh_golay_enc.sv bnh_hdr_crc.sv bnh_hdr_enc.sv bnh_golay_dec.sv bnh_hdr_dec.sv bnh_hdr_code_fv.sv
prep -top bnh_hdr_code_fv
cutpoint w:u_dec.g_word[*].u_golay_dec.out_*
encoder: chformal -remove c:correct_a c:detect_a
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_golay_enc.sv
../../rtl/bnh_hdr_crc.sv
../../rtl/bnh_hdr_enc.sv
../../rtl/bnh_golay_dec.sv
../../rtl/bnh_hdr_dec.sv
bnh_hdr_code_fv.sv
