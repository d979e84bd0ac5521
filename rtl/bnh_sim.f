-f rtl/bnh.f
-f rtl/models.f
formal/reorder/bnh_reorder_lookup_chk.sv
