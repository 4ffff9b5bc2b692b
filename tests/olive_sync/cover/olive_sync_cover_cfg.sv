// Cover points of the configuration: a write mid-frame, commit and each refusal rule, writes
// during preparation, a commit held off, the parity fault and its recovery by commit.
module olive_sync_cover_cfg
  import olive_sync_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input timing_t i_shadow,
    input logic    i_shadow_written,
    input logic    i_bit_end,
    input logic    i_bus_idle,
    input logic    i_spi_busy,
    input logic    i_rx_pending,
    input logic    i_pending,
    input logic    i_ready,
    input logic    i_commit_cond,
    input logic    i_shadow_timing_ok,
    input logic    i_shadow_mode_ok,
    input logic    i_shadow_legal,
    input logic    i_parity_mismatch,
    input logic    i_active_plausible,
    input logic    i_fail_silent,
    input logic    i_commit,
    input logic    i_refused,
    input logic    i_config_fault_set
);

  logic held_decision;

  // Everything of the commit condition but the idle SPI port and the quiet filter
  assign held_decision = i_pending && i_ready && !i_shadow_written && i_bit_end && i_bus_idle;

  c_config_write_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_shadow_written && !i_bus_idle);

  c_config_committed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit);

  // Refusal rules: SJW larger than PHASE_SEG2, a field out of range, an illegal mode code, a
  // shadow field whose stored parity does not match
  c_refused_sjw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_cond && (i_shadow.sjw > i_shadow.phase_seg2));

  c_refused_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_cond && !i_shadow_timing_ok && (i_shadow.sjw <= i_shadow.phase_seg2));

  c_refused_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_cond && !i_shadow_mode_ok);

  c_refused_parity :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_cond && i_shadow_timing_ok && i_shadow_mode_ok && !i_shadow_legal);

  // A write while the derived values are being prepared restarts the preparation; a pending
  // set at an idle bit end before they are ready waits
  c_write_while_preparing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_shadow_written && !i_ready);

  c_commit_waits_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pending && !i_ready && i_bit_end && i_bus_idle);

  c_commit_held_by_spi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_decision && i_spi_busy);

  c_commit_held_by_filter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_decision && i_rx_pending);

  // Parity fault, recovery by an accepted commit, a refusal that leaves fail-silent set, and a
  // commit in the clock of a mismatch that replaces the faulty set
  c_parity_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_config_fault_set);

  c_fault_recovered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_silent && i_commit_cond &&
                  i_shadow_legal);

  // An upset that keeps parity but leaves the active set implausible
  c_implausible_fault :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fail_silent && !i_parity_mismatch && !i_active_plausible);

  c_refused_in_fail_silent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_silent && i_refused);

  c_commit_over_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fail_silent && i_parity_mismatch && i_commit_cond && i_shadow_legal);

endmodule

bind olive_sync_cfg olive_sync_cover_cfg u_cover_cfg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_shadow(i_shadow),
    .i_shadow_written(i_shadow_written),
    .i_bit_end(i_bit_end),
    .i_bus_idle(i_bus_idle),
    .i_spi_busy(i_spi_busy),
    .i_rx_pending(i_rx_pending),
    .i_pending(pending_r),
    .i_ready(derived_ready),
    .i_commit_cond(commit_cond),
    .i_shadow_timing_ok(shadow_timing_ok),
    .i_shadow_mode_ok(shadow_mode_ok),
    .i_shadow_legal(shadow_legal),
    .i_parity_mismatch(parity_mismatch),
    .i_active_plausible(active_plausible),
    .i_fail_silent(fail_silent_r),
    .i_commit(o_commit),
    .i_refused(o_refused),
    .i_config_fault_set(o_config_fault_set)
);
