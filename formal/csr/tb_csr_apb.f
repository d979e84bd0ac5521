rtl/bnh_pkg.sv
rtl/bnh_rst_sync.sv
rtl/bnh_sync_bit.sv
rtl/bnh_sync_rst.sv
rtl/bnh_sync_pulse.sv
rtl/bnh_csr_apb.sv
rtl/bnh_csr.sv
rtl/bnh_csr_chk.sv
formal/csr/tb_csr_apb.sv
