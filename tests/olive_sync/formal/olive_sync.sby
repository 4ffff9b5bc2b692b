# SymbiYosys proofs of the olive_sync control properties: one task per property, named after it,
# tagged with its harness. Each harness reads the RTL without its own assertions (they are
# simulation SVA) and checks its property through fv_assert.
[tasks]
position_within_bit sync_core
position_within_longest_bit sync_core_any
position_beyond_longest_ends sync_core_any_ends
tx_sample_alternate sync_core
correction_within_sjw sync_core
one_sync_per_interval sync_core
transmitter_rule sync_core
tx_dominant_bounded tx_ctrl
holds_keep_pin_recessive tx_ctrl
active_changes_at_commit cfg
refused_set_never_active cfg
run_set_changes_at_commit_or_fault cfg
bad_frame_changes_nothing spi_regs

[options]
mode prove
sync_core: depth 3
sync_core_any: depth 24
sync_core_any_ends: depth 3
tx_ctrl: depth 3
cfg: depth 3
spi_regs: depth 3

[engines]
sync_core: smtbmc yices
sync_core_any: smtbmc yices
sync_core_any_ends: smtbmc yices
tx_ctrl: smtbmc yices
cfg: abc pdr
spi_regs: smtbmc yices

[script]
read_verilog -formal fv_armed.v fv_assert.v fv_assume.v
--pycode-begin--
rtl = "olive_sync_pkg.sv "
harness = {
    "sync_core": ("olive_sync_seg_fsm.sv olive_sync_resync.sv", "fv_sync_core", ""),
    "sync_core_any": ("olive_sync_seg_fsm.sv olive_sync_resync.sv", "fv_sync_core",
                      " -G ANY_CONFIG=1"),
    "sync_core_any_ends": ("olive_sync_seg_fsm.sv olive_sync_resync.sv", "fv_sync_core",
                           " -G ANY_CONFIG=1"),
    "tx_ctrl": ("olive_sync_tx_ctrl.sv", "fv_tx_ctrl", ""),
    "cfg": ("olive_sync_cfg.sv", "fv_cfg", ""),
    "spi_regs": ("olive_sync_spi_slave.sv olive_sync_regs.sv", "fv_spi_regs", ""),
}
for tag in sorted(tags & set(harness)):
    units, top, params = harness[tag]
    output("read_slang --ignore-assertions %s%s %s.sv --top %s -G PROPERTY=\"%s\"%s"
           % (rtl, units, top, top, task, params))
    output("prep -top %s" % top)
--pycode-end--

[files]
fv_armed.v
fv_assert.v
fv_assume.v
fv_sync_core.sv
fv_tx_ctrl.sv
fv_cfg.sv
fv_spi_regs.sv
../../../rtl/olive_sync/olive_sync_pkg.sv
../../../rtl/olive_sync/olive_sync_seg_fsm.sv
../../../rtl/olive_sync/olive_sync_resync.sv
../../../rtl/olive_sync/olive_sync_tx_ctrl.sv
../../../rtl/olive_sync/olive_sync_cfg.sv
../../../rtl/olive_sync/olive_sync_spi_slave.sv
../../../rtl/olive_sync/olive_sync_regs.sv
