# Operating modes: a frame in each mode, commits, mid-frame writes, illegal codes, timeouts
tests/olive_sync/top/olive_sync_tb_can_pkg.sv
-f rtl/olive_sync/olive_sync.f
tests/olive_sync/common/olive_sync_tb_spi_master.sv
tests/olive_sync/top/olive_sync_tb_transceiver.sv
tests/olive_sync/top/olive_sync_tb_bus.sv
tests/olive_sync/top/olive_sync_tb_bitstream.sv
tests/olive_sync/top/olive_sync_tb_harness.sv
tests/olive_sync/top/olive_sync_tb_remote_node.sv
# sigrok
