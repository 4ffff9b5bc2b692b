-f rtl/olive_sync/olive_sync.f
tests/olive_sync/common/olive_sync_tb_spi_master.sv
tests/olive_sync/top/olive_sync_tb_bit_driver.sv
tests/olive_sync/top/olive_sync_tb_bus.sv
