-f rtl/harq_crc.f
dv/harq/tb_harq_crc.sv
