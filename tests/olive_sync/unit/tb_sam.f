rtl/olive_sync/olive_sync_pkg.sv
rtl/olive_sync/olive_sync_rx_filter.sv
rtl/olive_sync/olive_sync_resync.sv
rtl/olive_sync/olive_sync_seg_fsm.sv
tests/olive_sync/unit/olive_sync_timing_model.sv
