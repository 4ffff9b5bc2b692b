# Target test: remote node at +1 % and -1 % bit rate
tests/olive_sync/top/olive_sync_tb_can_pkg.sv
-f rtl/olive_sync/olive_sync.f
tests/olive_sync/common/olive_sync_tb_spi_master.sv
tests/olive_sync/top/olive_sync_tb_transceiver.sv
tests/olive_sync/top/olive_sync_tb_bus.sv
tests/olive_sync/top/olive_sync_tb_bitstream.sv
tests/olive_sync/top/olive_sync_tb_harness.sv
tests/olive_sync/top/olive_sync_tb_remote_node.sv
# sigrok
