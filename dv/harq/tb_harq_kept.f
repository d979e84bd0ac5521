-f rtl/harq_kept.f
-f rtl/models.f
dv/harq/tb_harq_kept.sv
