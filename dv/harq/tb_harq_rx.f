-f rtl/harq_rx.f
-f rtl/models.f
dv/harq/tb_harq_rx.sv
