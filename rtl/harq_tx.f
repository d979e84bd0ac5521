rtl/bnh_harq_tx_frame.sv
rtl/bnh_harq_tx_req.sv
rtl/bnh_harq_tx_held.sv
rtl/bnh_harq_tx_ir.sv
rtl/bnh_harq_tx.sv
rtl/bnh_harq_tx_chk.sv
