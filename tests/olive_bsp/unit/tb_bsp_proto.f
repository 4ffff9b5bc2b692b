-f rtl/olive_bsp/olive_bsp.f
tests/olive_bsp/unit/olive_bsp_unit_frames_pkg.sv
