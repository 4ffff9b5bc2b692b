rtl/olive_bsp/olive_bsp_pkg.sv
rtl/olive_bsp/olive_bsp_stuff.sv
rtl/olive_bsp/olive_bsp_crc.sv
rtl/olive_bsp/olive_bsp_tx_frame.sv
rtl/olive_bsp/olive_bsp_rx_frame.sv
rtl/olive_bsp/olive_bsp_proto.sv
rtl/olive_bsp/olive_bsp_top.sv
