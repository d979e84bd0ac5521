[tasks]
bmc4
prove8
cover4

[options]
bmc4: mode bmc
prove8: mode prove
prove8: depth 3
bmc4: depth 13
cover4: mode cover
cover4: depth 13

[engines]
bmc4: abc bmc3
prove8: smtbmc bitwuzla
cover4: smtbmc yices

[script]
bmc4: read_slang --top bnh_txbuf_free_fv -G BLOCKS=4 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_txbuf_free.sv bnh_txbuf_free_fv.sv
prove8: read_slang -DINDUCTION --top bnh_txbuf_free_fv -G BLOCKS=8 -G CHAIN_MAX=8 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_txbuf_free.sv bnh_txbuf_free_fv.sv
cover4: read_slang -DCOVER --top bnh_txbuf_free_fv -G BLOCKS=4 bnh_pkg.sv bnh_ram_1r1w.sv bnh_fifo.sv bnh_txbuf_free.sv bnh_txbuf_free_fv.sv
prep -top bnh_txbuf_free_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_ram_1r1w.sv
../../rtl/bnh_fifo.sv
../../rtl/bnh_txbuf_free.sv
bnh_txbuf_free_fv.sv
