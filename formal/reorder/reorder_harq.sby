[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang --top bnh_reorder_harq_fv -G BUF_BYTES=2048 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_reorder_harq.sv bnh_reorder_harq_fv.sv
cover: read_slang -DCOVER --top bnh_reorder_harq_fv -G BUF_BYTES=2048 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_reorder_harq.sv bnh_reorder_harq_fv.sv
prep -top bnh_reorder_harq_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_ram_1r1w.sv
../../rtl/bnh_fifo.sv
../../rtl/bnh_reorder_harq.sv
bnh_reorder_harq_fv.sv
