// Bus monitor: run of consecutive recessive sample values (hard sync enabled after 10, bus idle
// after 11) and the bus dominant timeout on the filtered receive level. The sample value is the
// one the sampled bit takes (the triple-sampling majority when that is on).
module olive_sync_bus_mon
  import olive_sync_pkg::*;
#(
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_sample_now,
    input  logic i_sample_value,
    input  logic i_rx_level,
    output logic o_hs_enable,
    output logic o_bus_idle,
    output logic o_dom_timeout,
    output logic o_dom_timeout_set
);

  // Recessive sample count, saturating at the bus-idle threshold
  localparam int REC_COUNT_W = $clog2(BUS_IDLE_BITS + 1);
  localparam logic [REC_COUNT_W-1:0] REC_COUNT_ZERO = '0;
  localparam logic [REC_COUNT_W-1:0] REC_COUNT_STEP = REC_COUNT_W'(1);
  localparam logic [REC_COUNT_W-1:0] REC_COUNT_HS = REC_COUNT_W'(HS_ENABLE_BITS);
  localparam logic [REC_COUNT_W-1:0] REC_COUNT_IDLE = REC_COUNT_W'(BUS_IDLE_BITS);

  // Dominant run in clocks, saturating at D + 1: reaching it is the timeout
  localparam int DOM_RUN_W = $clog2(DOM_TIMEOUT_CLKS + 2);
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_ZERO = '0;
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_STEP = DOM_RUN_W'(1);
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_LIMIT = DOM_RUN_W'(DOM_TIMEOUT_CLKS + 1);

  logic [REC_COUNT_W-1:0] rec_count_r;
  logic [REC_COUNT_W-1:0] rec_count_nxt;
  logic                   hs_enable_r;
  logic                   bus_idle_r;
  logic [  DOM_RUN_W-1:0] dom_run_r;
  logic [  DOM_RUN_W-1:0] dom_run_nxt;
  logic                   dom_timeout_r;
  logic                   dom_timeout_nxt;
  logic                   dom_timeout_set_r;

  // The count moves only in the sample clock, so it and its two levels are new from the clock
  // of the sample point
  always_comb begin
    rec_count_nxt = rec_count_r;
    if (i_sample_now) begin
      if (i_sample_value == DOMINANT) begin
        rec_count_nxt = REC_COUNT_ZERO;
      end else if (rec_count_r < REC_COUNT_IDLE) begin
        rec_count_nxt = rec_count_r + REC_COUNT_STEP;
      end
    end
  end

  // dom_run_nxt counts the dominant clocks up to and including this one
  always_comb begin
    dom_run_nxt = DOM_RUN_ZERO;
    if (i_rx_level == DOMINANT) begin
      dom_run_nxt = (dom_run_r >= DOM_RUN_LIMIT) ? DOM_RUN_LIMIT : dom_run_r + DOM_RUN_STEP;
    end
  end

  assign dom_timeout_nxt = (dom_run_nxt == DOM_RUN_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_count_r <= REC_COUNT_ZERO;
      hs_enable_r <= 1'b0;
      bus_idle_r <= 1'b0;
      dom_run_r <= DOM_RUN_ZERO;
      dom_timeout_r <= 1'b0;
      dom_timeout_set_r <= 1'b0;
    end else begin
      rec_count_r <= rec_count_nxt;
      hs_enable_r <= (rec_count_nxt >= REC_COUNT_HS);
      bus_idle_r <= (rec_count_nxt >= REC_COUNT_IDLE);
      dom_run_r <= dom_run_nxt;
      dom_timeout_r <= dom_timeout_nxt;
      dom_timeout_set_r <= dom_timeout_nxt && !dom_timeout_r;
    end
  end

  assign o_hs_enable = hs_enable_r;
  assign o_bus_idle = bus_idle_r;
  assign o_dom_timeout = dom_timeout_r;
  assign o_dom_timeout_set = dom_timeout_set_r;

  // Assertions
`ifndef SYNTHESIS
  // Checker state only. Before the first reset the design state is arbitrary, so the assertions
  // start with it; the flag needs a known value before any reset, hence its initializer.
  /* verilator lint_off PROCASSINIT */  // the arming flag is set by reset, cleared only at time 0
  logic chk_armed_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_armed_r <= 1'b1;
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // The recessive count saturates at the bus-idle threshold
  a_rec_count_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    rec_count_r <= REC_COUNT_IDLE);

  // The count changes only at the end of a sample clock
  a_rec_count_on_sample : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !i_sample_now |=> $stable(rec_count_r));

  // A recessive sample counts up to the saturation value
  a_recessive_sample_counts : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_sample_now && (i_sample_value == RECESSIVE) && (rec_count_r < REC_COUNT_IDLE))
    |=> (rec_count_r == $past(rec_count_r) + REC_COUNT_STEP));

  // A dominant sample clears the count and both levels from the next clock
  a_dominant_sample_clears : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_sample_now && (i_sample_value == DOMINANT))
    |=> (rec_count_r == REC_COUNT_ZERO) && !o_hs_enable && !o_bus_idle);

  // A recessive sample value never clears the count, whatever the level of the sample clock
  a_recessive_sample_keeps : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_sample_now && (i_sample_value == RECESSIVE)) |=> (rec_count_r >= $past(rec_count_r)));

  // The two levels are exactly the thresholds of the count
  a_hs_enable_count : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_hs_enable == (rec_count_r >= REC_COUNT_HS));

  a_bus_idle_count : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_bus_idle == (rec_count_r >= REC_COUNT_IDLE));

  a_idle_implies_hs : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_bus_idle |-> o_hs_enable);

  // The dominant run never passes its saturation value
  a_dom_run_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    dom_run_r <= DOM_RUN_LIMIT);

  // The timeout level is high exactly after D + 1 consecutive dominant clocks
  a_dom_timeout_level : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_dom_timeout == (dom_run_r == DOM_RUN_LIMIT));

  // A recessive clock ends the timeout in the next clock
  a_dom_timeout_ends : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_rx_level == RECESSIVE) |=> !o_dom_timeout);

  // The set strobe is one clock wide and marks exactly the rise of the level
  a_dom_timeout_set_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_dom_timeout_set |=> !o_dom_timeout_set);

  a_dom_timeout_set_rise : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    1'b1 |=> (o_dom_timeout_set == $rose(o_dom_timeout)));

  // verilog_format: on
`endif

endmodule
