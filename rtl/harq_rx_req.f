rtl/bnh_pkg.sv
rtl/bnh_fifo.sv
rtl/bnh_fifo_chk.sv
rtl/bnh_ram_1r1w.sv
rtl/bnh_crc32.sv
rtl/bnh_harq_rx_req_bank.sv
rtl/bnh_harq_rx_req_scan.sv
rtl/bnh_harq_rx_req_crc.sv
rtl/bnh_harq_rx_req.sv
rtl/bnh_harq_rx_req_chk.sv
