// Transmit control: the transmit-bit latch, the transmit level with its dominant-timeout release
// and the listen-only and fail-silent holds, the pin flop, the bit-error compare at the sample
// clock, and the measurement of the own loop delay from the pin to the filtered receive edge.
module olive_sync_tx_ctrl
  import olive_sync_pkg::*;
#(
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_tx_point,
    input  logic                        i_tx_bit,
    input  logic                        i_tx_enable,
    input  logic                        i_sample_now,
    input  logic                        i_sample_value,
    input  logic                        i_rx_fall,
    input  segment_e                    i_segment,
    input  logic     [     FIELD_W-1:0] i_prescaler,
    input  op_mode_e                    i_mode,
    input  logic                        i_fail_silent,
    output logic                        o_can_tx,
    output logic                        o_tx_level,
    output logic                        o_bit_error,
    output logic                        o_tx_timeout_set,
    output logic                        o_tx_released,
    output logic                        o_loop_valid,
    output logic     [LOOP_DELAY_W-1:0] o_loop_delay,
    output logic                        o_loop_late
);

  // Dominant run of the transmit level in clocks before this one; at D the present clock is the
  // (D + 1)-th dominant one and the level is released at its end
  localparam int DOM_RUN_W = $clog2(DOM_TIMEOUT_CLKS + 1);
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_ZERO = '0;
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_STEP = DOM_RUN_W'(1);
  localparam logic [DOM_RUN_W-1:0] DOM_RUN_LIMIT = DOM_RUN_W'(DOM_TIMEOUT_CLKS);

  // Loop-delay count in clocks since the pin went dominant, saturating; the receive latency
  // LOOP_DELAY_FIXED_CLKS + P is taken off with one subtraction whose borrow is the compare
  localparam logic [LOOP_DELAY_W-1:0] LOOP_ZERO = '0;
  localparam logic [LOOP_DELAY_W-1:0] LOOP_STEP = LOOP_DELAY_W'(1);
  localparam logic [LOOP_DELAY_W-1:0] LOOP_MAX = '1;
  localparam logic [LOOP_DELAY_W:0] LOOP_FIXED = (LOOP_DELAY_W + 1)'(LOOP_DELAY_FIXED_CLKS);

  logic                    tx_level_r;
  logic                    tx_level_nxt;
  logic                    can_tx_r;
  logic                    can_tx_nxt;
  logic                    level_next;
  logic                    tx_enable_r;
  logic                    tx_enable_nxt;
  logic                    released_r;
  logic                    released_nxt;
  logic                    bit_error_r;
  logic                    bit_error_nxt;
  logic                    timeout_set_r;
  logic [   DOM_RUN_W-1:0] dom_run_r;
  logic [   DOM_RUN_W-1:0] dom_run_nxt;
  logic                    tx_dominant;
  logic                    force_release;
  logic                    hold;
  logic                    pin_forced;
  // Loop-delay measurement
  logic                    loop_armed_r;
  logic                    loop_armed_nxt;
  logic [LOOP_DELAY_W-1:0] loop_count_r;
  logic [LOOP_DELAY_W-1:0] loop_count_nxt;
  logic                    loop_valid_r;
  logic                    loop_valid_nxt;
  logic [LOOP_DELAY_W-1:0] loop_delay_r;
  logic [LOOP_DELAY_W-1:0] loop_delay_nxt;
  logic                    loop_late_r;
  logic                    loop_late_nxt;
  logic                    loop_arm;
  logic                    loop_edge;
  logic                    loop_record;
  logic [  LOOP_DELAY_W:0] loop_latency;
  logic [  LOOP_DELAY_W:0] loop_excess;

  assign tx_dominant   = (tx_level_r == DOMINANT);
  assign force_release = tx_dominant && (dom_run_r >= DOM_RUN_LIMIT);

  // Listen-only and fail-silent hold the transmit level; internal loopback keeps it off the pin
  assign hold          = (i_mode == MODE_LISTEN_ONLY) || i_fail_silent;
  assign pin_forced    = hold || (i_mode == MODE_LOOPBACK_INTERNAL);

  // The forced release has priority over a transmit point in the same clock. While released the
  // level stays recessive; the release ends at a transmit point with a recessive bit.
  always_comb begin
    level_next   = tx_level_r;
    released_nxt = released_r;
    if (force_release) begin
      level_next   = RECESSIVE;
      released_nxt = 1'b1;
    end else if (i_tx_point) begin
      if (released_r) begin
        level_next   = RECESSIVE;
        released_nxt = (i_tx_bit == DOMINANT);
      end else begin
        level_next = i_tx_bit;
      end
    end
  end

  // The holds act after the release logic, so the release and the latch run on underneath
  assign tx_level_nxt = hold ? RECESSIVE : level_next;
  assign can_tx_nxt = pin_forced ? RECESSIVE : level_next;

  assign tx_enable_nxt = i_tx_point ? i_tx_enable : tx_enable_r;

  // The compare uses the bit transmitted now and the enable latched with it
  assign bit_error_nxt = i_sample_now && tx_enable_r && (i_mode != MODE_LISTEN_ONLY)
                       && (tx_level_r != i_sample_value);

  // The run restarts after a release, whose next clock is recessive anyway
  assign dom_run_nxt = (tx_dominant && !force_release) ? dom_run_r + DOM_RUN_STEP : DOM_RUN_ZERO;

  // Loop delay. The pin is loaded dominant only in NORMAL and LOOPBACK_EXTERNAL, so the arming
  // needs no mode decode. The first receive edge while armed ends the window; an edge sooner
  // than the receive latency is not the echo. A sample clock without an edge closes the window.
  // A new arming restarts the count, also over an edge of the same clock.
  always_comb begin
    loop_arm = (can_tx_r == RECESSIVE) && (can_tx_nxt == DOMINANT);
    loop_edge = loop_armed_r && i_rx_fall;
    loop_latency = LOOP_FIXED + (LOOP_DELAY_W + 1)'(i_prescaler);
    loop_excess = {1'b0, loop_count_r} - loop_latency;
    loop_record = loop_edge && !loop_excess[LOOP_DELAY_W];
    loop_armed_nxt = loop_armed_r && !i_rx_fall && !i_sample_now;
    loop_count_nxt = loop_count_r;
    if (loop_arm) begin
      loop_armed_nxt = 1'b1;
      loop_count_nxt = LOOP_ZERO;
    end else if (loop_armed_r && (loop_count_r != LOOP_MAX)) begin
      loop_count_nxt = loop_count_r + LOOP_STEP;
    end
    loop_valid_nxt = loop_record;
    loop_delay_nxt = loop_record ? loop_excess[LOOP_DELAY_W-1:0] : loop_delay_r;
    // The echo is late when PROP_SEG has passed in its edge clock
    loop_late_nxt  = loop_record && ((i_segment == SEG_PHASE1) || (i_segment == SEG_PHASE2));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_level_r <= RECESSIVE;
      can_tx_r <= RECESSIVE;
      tx_enable_r <= 1'b0;
      released_r <= 1'b0;
      bit_error_r <= 1'b0;
      timeout_set_r <= 1'b0;
      dom_run_r <= DOM_RUN_ZERO;
      loop_armed_r <= 1'b0;
      loop_count_r <= LOOP_ZERO;
      loop_valid_r <= 1'b0;
      loop_delay_r <= LOOP_ZERO;
      loop_late_r <= 1'b0;
    end else begin
      tx_level_r <= tx_level_nxt;
      can_tx_r <= can_tx_nxt;
      tx_enable_r <= tx_enable_nxt;
      released_r <= released_nxt;
      bit_error_r <= bit_error_nxt;
      timeout_set_r <= force_release;
      dom_run_r <= dom_run_nxt;
      loop_armed_r <= loop_armed_nxt;
      loop_count_r <= loop_count_nxt;
      loop_valid_r <= loop_valid_nxt;
      loop_delay_r <= loop_delay_nxt;
      loop_late_r <= loop_late_nxt;
    end
  end

  assign o_can_tx = can_tx_r;
  assign o_tx_level = tx_level_r;
  assign o_bit_error = bit_error_r;
  assign o_tx_timeout_set = timeout_set_r;
  assign o_tx_released = released_r;
  assign o_loop_valid = loop_valid_r;
  assign o_loop_delay = loop_delay_r;
  assign o_loop_late = loop_late_r;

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

  logic chk_hold;
  logic chk_pin_off;
  assign chk_hold = (i_mode == MODE_LISTEN_ONLY) || i_fail_silent;
  assign chk_pin_off = chk_hold || (i_mode == MODE_LOOPBACK_INTERNAL);

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // A bit error is reported only in the clock after a sample clock
  a_bit_error_after_sample : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !i_sample_now |=> !o_bit_error);

  // The bit-error strobe is one clock wide for a one-clock sample strobe
  a_bit_error_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (o_bit_error && !i_sample_now) |=> !o_bit_error);

  // The compare takes the transmit level, the sample value and the enable latched with its bit
  a_bit_error_compare : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    i_sample_now
    |=> (o_bit_error == ($past(tx_enable_r) && ($past(i_mode) != MODE_LISTEN_ONLY)
                         && ($past(o_tx_level) != $past(i_sample_value)))));

  // Listen-only never reports a bit error
  a_bit_error_listen_only : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_mode == MODE_LISTEN_ONLY) |=> !o_bit_error);

  // The enable is latched at a transmit point and held between them
  a_enable_latch : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    i_tx_point |=> (tx_enable_r == $past(i_tx_enable)));

  a_enable_hold : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !i_tx_point |=> $stable(tx_enable_r));

  // The timeout strobe is one clock wide and comes with the rise of the release
  a_timeout_set_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_tx_timeout_set |=> !o_tx_timeout_set);

  a_timeout_set_releases : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_tx_timeout_set |-> o_tx_released && (o_tx_level == RECESSIVE) && (o_can_tx == RECESSIVE));

  a_release_rise : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !o_tx_released |=> !o_tx_released || o_tx_timeout_set);

  // While released the transmit level and the pin are recessive
  a_released_recessive : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_tx_released |-> (o_tx_level == RECESSIVE) && (o_can_tx == RECESSIVE));

  // The release ends only at a transmit point with a recessive bit
  a_release_end : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (o_tx_released && !(i_tx_point && (i_tx_bit == RECESSIVE))) |=> o_tx_released);

  // Unheld, the transmit level changes only in the clock after a transmit point or at a forced
  // release
  a_tx_level_changes : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !i_tx_point && !chk_hold |=> $stable(o_tx_level) || o_tx_timeout_set);

  // Unheld and outside a release the transmit level is the bit latched at the transmit point
  a_tx_level_follows : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_tx_point && !o_tx_released && !chk_hold)
    |=> o_tx_timeout_set || (o_tx_level == $past(i_tx_bit)));

  // The pin changes only after a transmit point, at a forced release, or at a hold or a mode
  // change (when it differed from the transmit level or is forced recessive)
  a_can_tx_changes : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !i_tx_point && !chk_pin_off && (o_can_tx == o_tx_level)
    |=> $stable(o_can_tx) || o_tx_timeout_set);

  // Holds: listen-only and fail-silent keep level and pin recessive in every clock
  a_hold_recessive : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    chk_hold |=> (o_tx_level == RECESSIVE) && (o_can_tx == RECESSIVE));

  // Internal loopback keeps the pin recessive
  a_loopback_internal_pin : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_mode == MODE_LOOPBACK_INTERNAL) |=> (o_can_tx == RECESSIVE));

  // NORMAL and LOOPBACK_EXTERNAL drive the transmit level on the pin
  a_pin_is_level : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    ((i_mode == MODE_NORMAL) || (i_mode == MODE_LOOPBACK_EXTERNAL)) |=> (o_can_tx == o_tx_level));

  // The pin is dominant only while the transmit level is
  a_pin_dominant_level : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (o_can_tx == DOMINANT) |-> (o_tx_level == DOMINANT));

  // verilog_format: on

  // Independent dominant run of the transmit level, this clock included, saturating above the
  // limit
  localparam int CHK_RUN_W = $clog2(DOM_TIMEOUT_CLKS + 3);
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_ZERO = '0;
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_ONE = CHK_RUN_W'(1);
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_MAX = CHK_RUN_W'(DOM_TIMEOUT_CLKS + 2);
  localparam logic [CHK_RUN_W-1:0] CHK_RUN_ALLOWED = CHK_RUN_W'(DOM_TIMEOUT_CLKS + 1);

  logic [CHK_RUN_W-1:0] chk_dom_run_r;
  logic [CHK_RUN_W-1:0] chk_dom_run;

  always_comb begin
    chk_dom_run = CHK_RUN_ZERO;
    if (o_tx_level == DOMINANT) begin
      chk_dom_run = (chk_dom_run_r == CHK_RUN_MAX) ? CHK_RUN_MAX : chk_dom_run_r + CHK_RUN_ONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_dom_run_r <= CHK_RUN_ZERO;
    end else begin
      chk_dom_run_r <= chk_dom_run;
    end
  end

  // Independent loop-delay window, seen from the pin: it opens in the first dominant clock of the
  // pin with a count of 0 and closes after the first receive edge or a sample clock
  localparam int CHK_LOOP_MAX = (1 << LOOP_DELAY_W) - 1;

  logic chk_prev_pin_r;
  logic chk_window_r;
  int   chk_since_r;
  logic chk_pin_rise;
  logic chk_window;
  int   chk_since;
  int   chk_latency;
  logic chk_record;

  always_comb begin
    chk_pin_rise = (o_can_tx == DOMINANT) && (chk_prev_pin_r == RECESSIVE);
    chk_window = chk_pin_rise || chk_window_r;
    chk_since = chk_pin_rise ? 0 : chk_since_r;
    chk_latency = LOOP_DELAY_FIXED_CLKS + int'(i_prescaler);
    chk_record = chk_window && i_rx_fall && (chk_since >= chk_latency);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_prev_pin_r <= RECESSIVE;
      chk_window_r <= 1'b0;
      chk_since_r <= 0;
    end else begin
      chk_prev_pin_r <= o_can_tx;
      chk_window_r <= chk_window && !i_rx_fall && !i_sample_now;
      chk_since_r <= (chk_since >= CHK_LOOP_MAX) ? CHK_LOOP_MAX : chk_since + 1;
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // The transmit level is never dominant for more than D + 1 consecutive clocks
  a_tx_dominant_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    chk_dom_run <= CHK_RUN_ALLOWED);

  // The (D + 1)-th consecutive dominant clock releases the transmit level
  a_tx_released_at_limit : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (chk_dom_run == CHK_RUN_ALLOWED) |=> o_tx_released && o_tx_timeout_set);

  // The design's window and count are the ones seen from the pin
  a_loop_window : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (loop_armed_r == chk_window) && (!chk_window || (int'(loop_count_r) == chk_since)));

  // A record exactly for the first edge at or after the receive latency in an open window, with
  // the count less the latency, and late exactly when PROP_SEG has passed in the edge clock
  a_loop_record : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    chk_record
    |=> o_loop_valid && (int'(o_loop_delay) == $past(chk_since) - $past(chk_latency))
        && (o_loop_late == (($past(i_segment) == SEG_PHASE1) || ($past(i_segment) == SEG_PHASE2))));

  a_loop_no_record : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    !chk_record |=> !o_loop_valid);

  // The delay register changes only with a record
  a_loop_delay_holds : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    $past(i_rst_n) && !o_loop_valid |-> $stable(o_loop_delay));

  // The late strobe comes only with a record, and records are single strobes
  a_loop_late_with_valid : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_loop_late |-> o_loop_valid);

  a_loop_valid_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    o_loop_valid |=> !o_loop_valid);

  // With the pin held off nothing is armed
  a_loop_idle_pin_off : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    chk_pin_off && (o_can_tx == RECESSIVE) |=> !loop_armed_r || $past(loop_armed_r));

  // verilog_format: on
`endif

  // Properties also proved by SymbiYosys (tests/olive_sync/formal)
`ifndef SYNTHESIS
  // Dominant runs of the transmit level and of the pin, this clock included, saturating above the
  // allowed D + 1
  localparam int FV_RUN_W = $clog2(DOM_TIMEOUT_CLKS + 3);
  localparam logic [FV_RUN_W-1:0] FV_RUN_ALLOWED = FV_RUN_W'(DOM_TIMEOUT_CLKS + 1);
  localparam logic [FV_RUN_W-1:0] FV_RUN_SAT = FV_RUN_W'(DOM_TIMEOUT_CLKS + 2);

  logic [FV_RUN_W-1:0] fv_level_run_r;
  logic [FV_RUN_W-1:0] fv_pin_run_r;
  logic [FV_RUN_W-1:0] fv_level_run;
  logic [FV_RUN_W-1:0] fv_pin_run;

  always_comb begin
    fv_level_run = '0;
    fv_pin_run   = '0;
    if (o_tx_level == DOMINANT) begin
      fv_level_run = (fv_level_run_r == FV_RUN_SAT) ? FV_RUN_SAT : fv_level_run_r + 1'b1;
    end
    if (o_can_tx == DOMINANT) begin
      fv_pin_run = (fv_pin_run_r == FV_RUN_SAT) ? FV_RUN_SAT : fv_pin_run_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fv_level_run_r <= '0;
      fv_pin_run_r   <= '0;
    end else begin
      fv_level_run_r <= fv_level_run;
      fv_pin_run_r   <= fv_pin_run;
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  p_tx_dominant_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (fv_level_run <= FV_RUN_ALLOWED) && (fv_pin_run <= FV_RUN_ALLOWED))
  else $error("tx_ctrl: tx_dominant_bounded");

  p_holds_keep_pin_recessive : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !chk_armed_r)
    (i_mode == MODE_LISTEN_ONLY) || (i_mode == MODE_LOOPBACK_INTERNAL) || i_fail_silent
    |=> (o_can_tx == RECESSIVE))
  else $error("tx_ctrl: holds_keep_pin_recessive");

  // verilog_format: on
`endif

endmodule
