[tasks]
word
header
cover

[options]
word: mode bmc
word: depth 5
header: mode bmc
header: depth 7
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
word: read_slang -DFORMAL --top bnh_golay_word_fv bnh_golay_enc.sv bnh_golay_dec.sv bnh_golay_word_fv.sv
word: prep -top bnh_golay_word_fv
word: async2sync
header: read_slang -DFORMAL --top bnh_hdr_code_fv bnh_pkg.sv bnh_golay_enc.sv bnh_hdr_crc.sv bnh_hdr_enc.sv bnh_golay_dec.sv bnh_hdr_dec.sv bnh_hdr_code_fv.sv
cover: read_slang -DFORMAL --top bnh_hdr_code_fv bnh_pkg.sv bnh_golay_enc.sv bnh_hdr_crc.sv bnh_hdr_enc.sv bnh_golay_dec.sv bnh_hdr_dec.sv bnh_hdr_code_fv.sv
~word: prep -top bnh_hdr_code_fv
~word: async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_golay_enc.sv
../../rtl/bnh_hdr_crc.sv
../../rtl/bnh_hdr_enc.sv
../../rtl/bnh_golay_dec.sv
../../rtl/bnh_hdr_dec.sv
bnh_hdr_code_fv.sv
bnh_golay_word_fv.sv
