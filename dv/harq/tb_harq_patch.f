-f rtl/harq_patch.f
dv/harq/tb_harq_patch.sv
