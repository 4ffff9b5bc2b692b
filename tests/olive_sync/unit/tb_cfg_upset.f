rtl/olive_sync/olive_sync_pkg.sv
tests/olive_sync/unit/olive_sync_tb_cfg_model.sv
rtl/olive_sync/olive_sync_regs.sv
rtl/olive_sync/olive_sync_cfg.sv
rtl/olive_sync/olive_sync_rx_filter.sv
rtl/olive_sync/olive_sync_resync.sv
rtl/olive_sync/olive_sync_seg_fsm.sv
rtl/olive_sync/olive_sync_bus_mon.sv
rtl/olive_sync/olive_sync_tx_ctrl.sv
