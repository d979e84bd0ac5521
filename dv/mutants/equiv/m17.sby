[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -formal bnh_fv_step.v
read_slang --top bnh_burst_fsm_eq bnh_pkg.sv bnh_burst_fsm.sv bnh_burst_fsm_mutant.sv bnh_burst_fsm_eq.sv
prep -top bnh_burst_fsm_eq

[files]
bnh_fv_step.v
gold/bnh_pkg.sv
gold/bnh_burst_fsm.sv
mutant/bnh_burst_fsm_mutant.sv
bnh_burst_fsm_eq.sv
