// Receive glitch filter: the filtered CAN level takes a new value only once the synchronized
// input has shown it on P + 1 consecutive clocks, so every pulse shorter than one quantum is
// removed and every real edge is delayed by the same fixed amount. In internal loopback the
// filter takes the transmit level instead of the synchronized pin.
module olive_sync_rx_filter
  import olive_sync_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_rx_sync,
    input  logic               i_tx_level,
    input  logic               i_loopback,
    input  logic [FIELD_W-1:0] i_prescaler,
    // A parity mismatch or fail-silent: the prescaler and mode may have been upset
    input  logic               i_config_fault,
    output logic               o_rx_level,
    output logic               o_rx_fall,
    output logic               o_pending
);

  localparam logic [FIELD_W-1:0] COUNT_ZERO = '0;
  localparam logic [FIELD_W-1:0] COUNT_STEP = FIELD_W'(1);

  logic               rx_level_r;
  logic               rx_level_nxt;
  logic [FIELD_W-1:0] differ_count_r;
  logic [FIELD_W-1:0] differ_count_nxt;
  logic               rx_fall_r;
  logic               rx_fall_nxt;
  logic               filter_in;

  // The loopback selection is after the synchronizer: both sources are flops of this clock
  assign filter_in = i_loopback ? i_tx_level : i_rx_sync;

  // differ_count_r is the number of consecutive earlier samples that differ from the level.
  // A sample equal to the level ends the qualification; a differing sample with P earlier
  // differing ones is the (P + 1)-th and moves the level. The >= keeps the counter from
  // wrapping should the prescaler ever drop below a running count.
  always_comb begin
    rx_level_nxt = rx_level_r;
    differ_count_nxt = COUNT_ZERO;
    if (filter_in != rx_level_r) begin
      if (differ_count_r >= i_prescaler) begin
        rx_level_nxt = filter_in;
      end else begin
        differ_count_nxt = differ_count_r + COUNT_STEP;
      end
    end
  end

  assign rx_fall_nxt = (rx_level_r == RECESSIVE) && (rx_level_nxt == DOMINANT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_level_r <= RECESSIVE;
      differ_count_r <= COUNT_ZERO;
      rx_fall_r <= 1'b0;
    end else begin
      rx_level_r <= rx_level_nxt;
      differ_count_r <= differ_count_nxt;
      rx_fall_r <= rx_fall_nxt;
    end
  end

  assign o_rx_level = rx_level_r;
  assign o_rx_fall  = rx_fall_r;
  assign o_pending  = (differ_count_r != COUNT_ZERO);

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

  // The qualification count never passes the prescaler
  a_count_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    differ_count_r <= i_prescaler);

  // Pending is exactly a transition being qualified
  a_pending_is_count : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    o_pending == (differ_count_r != COUNT_ZERO));

  // The falling-edge strobe is one clock wide
  a_fall_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    o_rx_fall |=> !o_rx_fall);

  // The strobe marks exactly the first dominant clock of the filtered level
  a_fall_is_first_dominant : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    1'b1 |=> (o_rx_fall == ((o_rx_level == DOMINANT) && ($past(o_rx_level) == RECESSIVE))));

  // verilog_format: on

  // Independent run length of the selected filter input, saturating above any legal prescaler
  localparam int CHK_RUN_W = FIELD_W + 1;
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_ZERO = '0;
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_ONE = CHK_RUN_W'(1);
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_MAX = '1;

  logic                 chk_prev_sync_r;
  logic [CHK_RUN_W-1:0] chk_prev_run_r;
  logic [CHK_RUN_W-1:0] chk_run;
  logic [CHK_RUN_W-1:0] chk_needed;
  logic                 chk_source;

  // The source the mode selects, written out apart from the design's mux
  always_comb begin
    if (i_loopback) begin
      chk_source = i_tx_level;
    end else begin
      chk_source = i_rx_sync;
    end
  end

  // chk_run: consecutive clocks, this one included, on which the input has had its present value
  always_comb begin
    chk_run = CHK_RUN_ONE;
    if ((chk_source == chk_prev_sync_r) && (chk_prev_run_r != CHK_RUN_ZERO)) begin
      chk_run = (chk_prev_run_r == CHK_RUN_MAX) ? CHK_RUN_MAX : chk_prev_run_r + CHK_RUN_ONE;
    end
  end

  assign chk_needed = CHK_RUN_W'(i_prescaler) + CHK_RUN_ONE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_prev_sync_r <= RECESSIVE;
      chk_prev_run_r  <= CHK_RUN_ZERO;
    end else begin
      chk_prev_sync_r <= chk_source;
      chk_prev_run_r  <= chk_run;
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // The level holds unless the selected input has shown one value on P + 1 consecutive clocks
  a_level_needs_run : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    (chk_run < chk_needed) |=> $stable(o_rx_level));

  // A selected input held on P + 1 consecutive clocks is the level from the next clock
  a_level_follows_run : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    (chk_run >= chk_needed) |=> (o_rx_level == $past(chk_source)));

  // In internal loopback the pin is ignored: with the transmit level steady for P + 1 clocks the
  // level is the transmit level, whatever the pin shows
  a_loopback_ignores_pin : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r || i_config_fault)
    i_loopback && (chk_run >= chk_needed) |=> (o_rx_level == $past(i_tx_level)));

  // verilog_format: on
`endif

endmodule
