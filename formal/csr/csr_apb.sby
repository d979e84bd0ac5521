[tasks]
safe
cover

[options]
safe: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
safe: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal bnh_fv_step.v
safe: read_slang --top bnh_csr_apb_fv bnh_rst_sync.sv bnh_sync_bit.sv bnh_sync_rst.sv bnh_csr_apb.sv bnh_csr_apb_fv.sv
cover: read_slang -DCOVER --top bnh_csr_apb_fv bnh_rst_sync.sv bnh_sync_bit.sv bnh_sync_rst.sv bnh_csr_apb.sv bnh_csr_apb_fv.sv
prep -top bnh_csr_apb_fv

[files]
../common/bnh_fv_step.v
../../rtl/bnh_rst_sync.sv
../../rtl/bnh_sync_bit.sv
../../rtl/bnh_sync_rst.sv
../../rtl/bnh_csr_apb.sv
bnh_csr_apb_fv.sv
