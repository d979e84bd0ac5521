-f rtl/harq_rx_req.f
-f rtl/models.f
dv/harq/tb_harq_rx_req.sv
