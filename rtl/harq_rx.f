rtl/bnh_pkg.sv
rtl/bnh_rs_pkg.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
rtl/bnh_rs_bm.sv
rtl/bnh_rs_root_count.sv
rtl/bnh_rs_chien_forney.sv
rtl/bnh_harq_replay.sv
rtl/bnh_harq_replay_chk.sv
rtl/bnh_golay_enc.sv
rtl/bnh_golay_dec.sv
rtl/bnh_hdr_crc.sv
rtl/bnh_hdr_enc.sv
rtl/bnh_hdr_dec.sv
rtl/bnh_hdr_dec_chk.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_harq_kept.sv
rtl/bnh_harq_kept_chk.sv
rtl/bnh_harq_patch.sv
rtl/bnh_harq_patch_chk.sv
rtl/bnh_harq_crc.sv
rtl/bnh_harq_crc_chk.sv
rtl/bnh_crc32.sv
rtl/bnh_harq_rx_req_bank.sv
rtl/bnh_harq_rx_req_scan.sv
rtl/bnh_harq_rx_req_crc.sv
rtl/bnh_harq_rx_req.sv
rtl/bnh_harq_rx_req_chk.sv
rtl/bnh_harq_rx_held.sv
rtl/bnh_harq_rx.sv
rtl/bnh_harq_rx_chk.sv
rtl/bnh_harq_rx_held_book_chk.sv
