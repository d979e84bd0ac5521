[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top bnh_reorder_lookup_fv bnh_pkg.sv bnh_reorder_lookup.sv bnh_reorder_lookup_fv.sv
cover: read_slang -DCOVER --top bnh_reorder_lookup_fv bnh_pkg.sv bnh_reorder_lookup.sv bnh_reorder_lookup_fv.sv
prep -top bnh_reorder_lookup_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_reorder_lookup.sv
bnh_reorder_lookup_fv.sv
