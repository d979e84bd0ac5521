[tasks]
safe
live
cover

[options]
safe: mode prove
live: mode prove
cover: mode cover
cover: depth 60

[engines]
safe: abc pdr
live: abc pdr
cover: smtbmc yices

[script]
safe: read_slang --top bnh_ingress_sched_fv bnh_pkg.sv bnh_ingress_sched.sv bnh_ingress_sched_fv.sv
live: read_slang -DLIVE --top bnh_ingress_sched_fv bnh_pkg.sv bnh_ingress_sched.sv bnh_ingress_sched_fv.sv
cover: read_slang -DCOVER --top bnh_ingress_sched_fv bnh_pkg.sv bnh_ingress_sched.sv bnh_ingress_sched_fv.sv
prep -top bnh_ingress_sched_fv
async2sync

[files]
../../rtl/bnh_pkg.sv
../../rtl/bnh_ingress_sched.sv
bnh_ingress_sched_fv.sv
