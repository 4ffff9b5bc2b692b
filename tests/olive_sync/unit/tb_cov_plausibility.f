rtl/olive_sync/olive_sync_pkg.sv
rtl/olive_sync/olive_sync_cfg.sv
