rtl/bnh_reorder_alloc.sv
rtl/bnh_reorder_slots.sv
rtl/bnh_reorder_rx.sv
rtl/bnh_reorder_lookup.sv
rtl/bnh_reorder_deliver.sv
rtl/bnh_reorder_egress.sv
rtl/bnh_reorder_store.sv
rtl/bnh_reorder_harq.sv
rtl/bnh_reorder.sv
rtl/bnh_reorder_chk.sv
rtl/bnh_reorder_harq_book_chk.sv
