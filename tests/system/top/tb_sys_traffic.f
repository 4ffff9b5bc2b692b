# olive_sync and olive_bsp on one bus with two remote nodes at offsets chosen by seed (+1 % and 0,
# -1 % and 0, +0.6 % and -0.6 %), 1.0 us loop delay
tests/olive_sync/top/olive_sync_tb_can_pkg.sv
-f rtl/olive_sync/olive_sync.f
-f rtl/olive_bsp/olive_bsp.f
tests/olive_sync/common/olive_sync_tb_spi_master.sv
tests/olive_sync/top/olive_sync_tb_transceiver.sv
tests/olive_sync/top/olive_sync_tb_bus.sv
tests/olive_sync/top/olive_sync_tb_bitstream.sv
tests/olive_sync/top/olive_sync_tb_harness.sv
tests/olive_sync/top/olive_sync_tb_remote_node.sv
tests/system/top/olive_sys_tb_system.sv
# sigrok
