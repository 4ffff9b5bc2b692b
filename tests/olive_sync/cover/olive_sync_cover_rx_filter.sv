// Cover points of the receive filter: a pulse shorter than one quantum removed, the internal
// loopback path. Bound into every olive_sync_rx_filter.
module olive_sync_cover_rx_filter (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_sync,
    input logic i_tx_level,
    input logic i_loopback,
    input logic i_rx_level,
    input logic i_rx_fall,
    input logic i_pending
);

  logic filter_in;

  assign filter_in = i_loopback ? i_tx_level : i_rx_sync;

  // A transition under qualification that the input takes back: a glitch filtered out
  c_glitch_filtered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pending && (filter_in == i_rx_level));

  // A receive edge taken from the transmit level in LOOPBACK_INTERNAL
  c_loopback_internal_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_loopback && i_rx_fall);

endmodule

bind olive_sync_rx_filter olive_sync_cover_rx_filter u_cover_rx_filter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rx_sync(i_rx_sync),
    .i_tx_level(i_tx_level),
    .i_loopback(i_loopback),
    .i_rx_level(o_rx_level),
    .i_rx_fall(o_rx_fall),
    .i_pending(o_pending)
);
