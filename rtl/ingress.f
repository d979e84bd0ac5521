rtl/bnh_ingress_arb.sv
rtl/bnh_ingress_pack.sv
rtl/bnh_ingress_queue.sv
rtl/bnh_ingress_sched.sv
rtl/bnh_ingress.sv
rtl/bnh_ingress_pack_chk.sv
rtl/bnh_ingress_chk.sv
