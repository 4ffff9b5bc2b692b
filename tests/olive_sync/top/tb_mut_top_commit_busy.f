# Commit held off by an SPI frame in progress, at the top level
-f rtl/olive_sync/olive_sync.f
tests/olive_sync/common/olive_sync_tb_spi_master.sv
