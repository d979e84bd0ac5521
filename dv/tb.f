--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/bnh_tb_if.sv
dv/tb/bnh_tb_pkg.sv
dv/tb/tb_sched_probe.sv
dv/tb/tb_harq_probe_top.sv
dv/tb/tb_harq_probe_kept.sv
dv/tb/tb_harq_probe_dlv.sv
dv/tb/tb_top.sv
