build/gl/bnh_top_gates_flat.v
-f
build/gl/rtl_units.f
build/gl/bnh_top_rtl.sv
formal/reorder/bnh_reorder_lookup_chk.sv
-f
rtl/models.f
dv/gl/bnh_top_gl.sv
