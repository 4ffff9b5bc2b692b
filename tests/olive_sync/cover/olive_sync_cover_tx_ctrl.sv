// Cover points of transmit control: bit error, the transmit dominant timeout and its release,
// the listen-only and fail-silent holds, and every outcome of the loop-delay window.
module olive_sync_cover_tx_ctrl
  import olive_sync_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_tx_point,
    input logic     i_tx_bit,
    input logic     i_tx_enable,
    input logic     i_sample_now,
    input logic     i_rx_fall,
    input op_mode_e i_mode,
    input logic     i_fail_silent,
    input logic     i_bit_error,
    input logic     i_tx_timeout_set,
    input logic     i_tx_released,
    input logic     i_loop_valid,
    input logic     i_loop_late,
    input logic     i_loop_armed,
    input logic     i_loop_edge,
    input logic     i_loop_record
);

  c_bit_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bit_error);

  // Transmit dominant timeout, in NORMAL and in LOOPBACK_INTERNAL (where it guards the
  // receive path); then a dominant bit keeps the release, a recessive one ends it
  c_tx_dom_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_timeout_set);

  c_tx_dom_timeout_loopback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_timeout_set && (i_mode == MODE_LOOPBACK_INTERNAL));

  c_tx_release_kept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_point && i_tx_released && (i_tx_bit == DOMINANT));

  c_tx_release_ended :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_point && i_tx_released && (i_tx_bit == RECESSIVE));

  // A dominant bit offered while the mode or fail-silent holds the transmitter recessive
  c_listen_only_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_point && i_tx_enable && (i_tx_bit == DOMINANT) && (i_mode == MODE_LISTEN_ONLY));

  c_fail_silent_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_point && (i_tx_bit == DOMINANT) && i_fail_silent);

  // Loop delay: a record, a late echo, an edge too early to be the echo, a window closed by
  // the sample clock with no edge
  c_loop_delay_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_valid);

  c_loop_delay_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_late);

  c_loop_edge_too_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_edge && !i_loop_record);

  c_loop_window_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop_armed && i_sample_now && !i_rx_fall);

endmodule

bind olive_sync_tx_ctrl olive_sync_cover_tx_ctrl u_cover_tx_ctrl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tx_point(i_tx_point),
    .i_tx_bit(i_tx_bit),
    .i_tx_enable(i_tx_enable),
    .i_sample_now(i_sample_now),
    .i_rx_fall(i_rx_fall),
    .i_mode(i_mode),
    .i_fail_silent(i_fail_silent),
    .i_bit_error(o_bit_error),
    .i_tx_timeout_set(o_tx_timeout_set),
    .i_tx_released(o_tx_released),
    .i_loop_valid(o_loop_valid),
    .i_loop_late(o_loop_late),
    .i_loop_armed(loop_armed_r),
    .i_loop_edge(loop_edge),
    .i_loop_record(loop_record)
);
