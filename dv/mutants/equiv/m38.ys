# m38 against the unchanged request-section CRC at the smallest and largest builds. The CRC input
# valid is left unmatched, because the mutant raises it alone after a clear. Every other register
# and output is matched by name, identical logic is shared forward only, so that no merge ties the
# two input valids together, and the rest is proved over two steps and then by induction.
read_slang --top bnh_harq_rx_req_crc --top bnh_harq_rx_req_crc_mutant -G SEC_AW=2 -G WORD_W=7 -G RANGE_CNT_W=6 gold/bnh_pkg.sv gold/bnh_crc32.sv gold/bnh_harq_rx_req_crc.sv mutant/bnh_harq_rx_req_crc_mutant.sv
proc
setattr -mod -unset top
flatten
opt_clean
async2sync
equiv_make -blacklist m38.blacklist bnh_harq_rx_req_crc bnh_harq_rx_req_crc_mutant equiv
hierarchy -top equiv
equiv_struct -icells -fwonly $mux -fwonly $dff -fwonly $logic_and -fwonly $and
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert

# 2 MIB
design -reset
read_slang --top bnh_harq_rx_req_crc --top bnh_harq_rx_req_crc_mutant -G SEC_AW=7 -G WORD_W=11 -G RANGE_CNT_W=11 gold/bnh_pkg.sv gold/bnh_crc32.sv gold/bnh_harq_rx_req_crc.sv mutant/bnh_harq_rx_req_crc_mutant.sv
proc
setattr -mod -unset top
flatten
opt_clean
async2sync
equiv_make -blacklist m38.blacklist bnh_harq_rx_req_crc bnh_harq_rx_req_crc_mutant equiv
hierarchy -top equiv
equiv_struct -icells -fwonly $mux -fwonly $dff -fwonly $logic_and -fwonly $and
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
