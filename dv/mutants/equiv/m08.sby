[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal bnh_fv_step.v
read_slang --top bnh_csr_apb_eq bnh_rst_sync.sv bnh_sync_bit.sv bnh_sync_rst.sv bnh_csr_apb.sv bnh_csr_apb_mutant.sv bnh_csr_apb_eq.sv
prep -top bnh_csr_apb_eq

[files]
bnh_fv_step.v
gold/bnh_rst_sync.sv
gold/bnh_sync_bit.sv
gold/bnh_sync_rst.sv
gold/bnh_csr_apb.sv
mutant/bnh_csr_apb_mutant.sv
bnh_csr_apb_eq.sv
