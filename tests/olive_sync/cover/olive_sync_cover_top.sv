// Cover points that span units: every operating mode in use, triple sampling in use, reset in
// operation, hard sync during intermission and after bus idle. Bound into olive_sync_top.
module olive_sync_cover_top
  import olive_sync_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input op_mode_e     i_mode,
    input logic         i_sam,
    input logic         i_sample_point,
    input sync_action_e i_action,
    input logic         i_hs_enable,
    input logic         i_bus_idle,
    input logic         i_tx_level,
    input logic         i_fail_silent
);

  logic hard_sync_edge;
  logic in_frame_r;

  assign hard_sync_edge = i_hs_enable && ((i_action == ACT_RESTART) || (i_action == ACT_NEW_BIT));

  // A frame has started since reset: a hard sync has been made
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (hard_sync_edge) begin
      in_frame_r <= 1'b1;
    end
  end

  c_mode_normal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sample_point && (i_mode == MODE_NORMAL));

  c_mode_listen_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sample_point && (i_mode == MODE_LISTEN_ONLY));

  c_mode_loopback_internal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sample_point && (i_mode == MODE_LOOPBACK_INTERNAL));

  c_mode_loopback_external :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sample_point && (i_mode == MODE_LOOPBACK_EXTERNAL));

  // Fail-silent: reception goes on, on the default timing set
  c_fail_silent_receiving :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sample_point && i_fail_silent);

  c_sam_in_use :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sample_point && i_sam);

  // Hard sync in the third intermission bit (hard sync enabled, bus not yet idle), and the
  // start of frame after bus idle
  c_hard_sync_intermission :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hard_sync_edge && !i_bus_idle);

  c_hard_sync_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hard_sync_edge && i_bus_idle);

  // Reset applied in operation, in the first clock of reset when the flops still show the state
  // it cuts: inside a frame (after a hard sync, bus not idle) and while driving dominant
  c_reset_mid_frame :
  cover property (@(posedge i_clk) $fell(i_rst_n) && in_frame_r && !i_bus_idle);

  c_reset_while_transmitting :
  cover property (@(posedge i_clk) $fell(i_rst_n) && in_frame_r && (i_tx_level == DOMINANT));

endmodule

bind olive_sync_top olive_sync_cover_top u_cover_top (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mode(mode),
    .i_sam(sam),
    .i_sample_point(sample_point),
    .i_action(action),
    .i_hs_enable(hs_enable),
    .i_bus_idle(bus_idle),
    .i_tx_level(tx_level),
    .i_fail_silent(fail_silent)
);
