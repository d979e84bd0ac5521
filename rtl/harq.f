rtl/bnh_harq_tx_frame.sv
rtl/bnh_harq_tx_req.sv
rtl/bnh_harq_tx_held.sv
rtl/bnh_harq_tx_ir.sv
rtl/bnh_harq_tx.sv
rtl/bnh_harq_tx_chk.sv
rtl/bnh_harq_kept.sv
rtl/bnh_harq_kept_chk.sv
rtl/bnh_harq_replay.sv
rtl/bnh_harq_replay_chk.sv
rtl/bnh_harq_patch.sv
rtl/bnh_harq_patch_chk.sv
rtl/bnh_harq_crc.sv
rtl/bnh_harq_crc_chk.sv
rtl/bnh_harq_rx_req_bank.sv
rtl/bnh_harq_rx_req_scan.sv
rtl/bnh_harq_rx_req_crc.sv
rtl/bnh_harq_rx_req.sv
rtl/bnh_harq_rx_req_chk.sv
rtl/bnh_harq_rx_held.sv
rtl/bnh_harq_rx.sv
rtl/bnh_harq_rx_chk.sv
rtl/bnh_harq_rx_held_book_chk.sv
