-f rtl/harq_replay.f
dv/irs/tb_harq_replay.sv
