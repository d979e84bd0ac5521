[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang --top bnh_harq_rx_held_fv -G BUF_BYTES=8192 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_harq_rx_held.sv bnh_harq_rx_held_fv.sv
cover: read_slang -DCOVER --top bnh_harq_rx_held_fv -G BUF_BYTES=8192 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_harq_rx_held.sv bnh_harq_rx_held_fv.sv
prep -top bnh_harq_rx_held_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_ram_1r1w.sv
../../rtl/bnh_fifo.sv
../../rtl/bnh_harq_rx_held.sv
bnh_harq_rx_held_fv.sv
