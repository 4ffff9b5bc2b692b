// Formal harness of the transmit control with every input free: the dominant timeout bounds the
// transmit level, and the holds keep the pin recessive. DOM_TIMEOUT_CLKS is the specification's
// smallest legal value, 16, instead of the default 40 000.
module fv_tx_ctrl
  import olive_sync_pkg::*;
#(
    parameter string PROPERTY = "",
    parameter int DOM_TIMEOUT_CLKS = DOM_TIMEOUT_MIN
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_tx_point,
    input logic                   i_tx_bit,
    input logic                   i_tx_enable,
    input logic                   i_sample_now,
    input logic                   i_sample_value,
    input logic                   i_rx_fall,
    input segment_e               i_segment,
    input logic     [FIELD_W-1:0] i_prescaler,
    input op_mode_e               i_mode,
    input logic                   i_fail_silent
);

  // Consecutive dominant clocks of the transmit level and of the pin, this clock included,
  // saturating one above the allowed run
  localparam int RUN_W = $clog2(DOM_TIMEOUT_CLKS + 3);
  localparam logic [RUN_W-1:0] RUN_ALLOWED = RUN_W'(DOM_TIMEOUT_CLKS + 1);
  localparam logic [RUN_W-1:0] RUN_SAT = RUN_W'(DOM_TIMEOUT_CLKS + 2);

  logic can_tx;
  logic tx_level;
  logic bit_error;
  logic tx_timeout_set;
  logic tx_released;
  logic loop_valid;
  logic [LOOP_DELAY_W-1:0] loop_delay;
  logic loop_late;

  olive_sync_tx_ctrl #(
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT_CLKS)
  ) u_tx_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_point      (i_tx_point),
      .i_tx_bit        (i_tx_bit),
      .i_tx_enable     (i_tx_enable),
      .i_sample_now    (i_sample_now),
      .i_sample_value  (i_sample_value),
      .i_rx_fall       (i_rx_fall),
      .i_segment       (i_segment),
      .i_prescaler     (i_prescaler),
      .i_mode          (i_mode),
      .i_fail_silent   (i_fail_silent),
      .o_can_tx        (can_tx),
      .o_tx_level      (tx_level),
      .o_bit_error     (bit_error),
      .o_tx_timeout_set(tx_timeout_set),
      .o_tx_released   (tx_released),
      .o_loop_valid    (loop_valid),
      .o_loop_delay    (loop_delay),
      .o_loop_late     (loop_late)
  );

  // Observer state
  logic [RUN_W-1:0] level_run_r;
  logic [RUN_W-1:0] pin_run_r;
  logic [RUN_W-1:0] level_run;
  logic [RUN_W-1:0] pin_run;
  logic hold_r;

  function automatic logic [RUN_W-1:0] run_step(input logic [RUN_W-1:0] run, input logic level);
    if (level != DOMINANT) begin
      return '0;
    end
    return (run == RUN_SAT) ? RUN_SAT : run + 1'b1;
  endfunction

  assign level_run = run_step(level_run_r, tx_level);
  assign pin_run   = run_step(pin_run_r, can_tx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_run_r <= '0;
      pin_run_r <= '0;
      hold_r <= 1'b0;
    end else begin
      level_run_r <= level_run;
      pin_run_r <= pin_run;
      // Listen-only, internal loopback or fail-silent in the clock before
      hold_r <= (i_mode == MODE_LISTEN_ONLY) || (i_mode == MODE_LOOPBACK_INTERNAL) || i_fail_silent;
    end
  end

  logic check;

  fv_armed u_armed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_check(check)
  );

  // Induction invariant: the unit's own dominant run agrees with the observed one, and the pin is
  // dominant only within a dominant run of the transmit level
  if (PROPERTY != "") begin : g_invariants
    fv_assert u_run (
        .i_check(check),
        .i_ok   (((tx_level != DOMINANT) || (int'(u_tx_ctrl.dom_run_r) + 1 == int'(level_run)))
                 && (pin_run <= level_run))
    );
  end

  if ((PROPERTY == "tx_dominant_bounded") || (PROPERTY == "all")) begin : g_tx_dominant_bounded
    fv_assert u_check (
        .i_check(check),
        .i_ok   ((level_run <= RUN_ALLOWED) && (pin_run <= RUN_ALLOWED))
    );
  end

  if ((PROPERTY == "holds_keep_pin_recessive") || (PROPERTY == "all"))
  begin : g_holds_keep_pin_recessive
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!hold_r || (can_tx == RECESSIVE))
    );
  end

endmodule
