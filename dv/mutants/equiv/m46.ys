# m46 against the unchanged patch mapper at both decoder depths: every register and output is
# matched by name and proved equal over two steps, then by induction. The table is a flop array
# at 64 KiB, and the mutated line does not involve the buffer size.
read_slang --top bnh_harq_patch --top bnh_harq_patch_mutant -G BUF_BYTES=65536 -G IRS_DEPTH=8 gold/bnh_pkg.sv gold/bnh_ram_1r1w.sv gold/bnh_harq_patch.sv mutant/bnh_harq_patch_mutant.sv
proc
setattr -mod -unset top
flatten
opt_clean
memory -nomap
memory_map
opt_clean
async2sync
equiv_make bnh_harq_patch bnh_harq_patch_mutant equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert

# DEPTH 16
design -reset
read_slang --top bnh_harq_patch --top bnh_harq_patch_mutant -G BUF_BYTES=65536 -G IRS_DEPTH=16 gold/bnh_pkg.sv gold/bnh_ram_1r1w.sv gold/bnh_harq_patch.sv mutant/bnh_harq_patch_mutant.sv
proc
setattr -mod -unset top
flatten
opt_clean
memory -nomap
memory_map
opt_clean
async2sync
equiv_make bnh_harq_patch bnh_harq_patch_mutant equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
