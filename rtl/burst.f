rtl/bnh_crc32.sv
rtl/bnh_burst_fifo.sv
rtl/bnh_burst_intake.sv
rtl/bnh_burst_fsm.sv
rtl/bnh_burst_plan.sv
rtl/bnh_burst_asm.sv
rtl/bnh_burst.sv
rtl/bnh_burst_chk.sv
