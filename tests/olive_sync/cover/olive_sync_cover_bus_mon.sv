// Cover points of the bus monitor: hard sync enabled before bus idle, a start of frame on an idle
// bus, the bus dominant timeout and a dominant run of exactly the timeout that raises nothing.
module olive_sync_cover_bus_mon
  import olive_sync_pkg::*;
#(
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS,
    parameter int DOM_RUN_W = 1
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_sample_now,
    input logic                 i_sample_value,
    input logic                 i_rx_level,
    input logic                 i_hs_enable,
    input logic                 i_bus_idle,
    input logic                 i_dom_timeout_set,
    input logic [DOM_RUN_W-1:0] i_dom_run
);

  // Ten recessive samples but not eleven: the third intermission bit
  c_hs_enabled_not_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hs_enable && !i_bus_idle);

  c_dominant_after_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bus_idle && i_sample_now && (i_sample_value == DOMINANT));

  c_bus_dom_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dom_timeout_set);

  // Exactly DOM_TIMEOUT_CLKS dominant clocks, then recessive: the limit is not passed
  c_bus_dom_exact_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dom_run == DOM_RUN_W'(DOM_TIMEOUT_CLKS)) && (i_rx_level == RECESSIVE));

endmodule

bind olive_sync_bus_mon olive_sync_cover_bus_mon #(
    .DOM_TIMEOUT_CLKS(DOM_TIMEOUT_CLKS),
    .DOM_RUN_W(DOM_RUN_W)
) u_cover_bus_mon (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_sample_now(i_sample_now),
    .i_sample_value(i_sample_value),
    .i_rx_level(i_rx_level),
    .i_hs_enable(o_hs_enable),
    .i_bus_idle(o_bus_idle),
    .i_dom_timeout_set(o_dom_timeout_set),
    .i_dom_run(dom_run_r)
);
