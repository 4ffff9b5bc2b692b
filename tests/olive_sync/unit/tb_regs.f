rtl/olive_sync/olive_sync_pkg.sv
tests/olive_sync/unit/olive_sync_tb_cfg_model.sv
rtl/olive_sync/olive_sync_regs.sv
