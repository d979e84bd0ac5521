rtl/bnh_pkg.sv
-f build/gl/cells.f
build/gl/bnh_top_gates.v
-f rtl/models.f
dv/gl/bnh_top_gl.sv
