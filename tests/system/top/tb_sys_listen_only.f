# olive_sync in listen-only mode with olive_bsp: two remote nodes exchange frames, nothing driven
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
