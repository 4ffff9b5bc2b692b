-f rtl/olive_bsp/olive_bsp.f
