// Formal harness of the configuration transfer with every input free (shadow set, stored parity,
// writes, bit end, bus idle, SPI busy, filter state): when the active set may change, and which
// set may become active. The timing parameters are the default set.
module fv_cfg
  import olive_sync_pkg::*;
#(
    parameter string PROPERTY = ""
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input timing_t                        i_shadow,
    input mode_cfg_t                      i_shadow_mode,
    input logic      [FIELD_PARITY_W-1:0] i_shadow_parity,
    input logic                           i_shadow_written,
    input logic                           i_bit_end,
    input logic                           i_bus_idle,
    input logic                           i_spi_busy,
    input logic                           i_rx_pending,
    input logic                           i_rx_level
);

  timing_t active;
  mode_cfg_t active_mode;
  timing_derived_t derived;
  op_mode_e mode;
  logic sam;
  timing_derived_t run_derived;
  op_mode_e run_mode;
  logic run_sam;
  logic pending;
  logic shadow_valid;
  logic commit;
  logic refused;
  logic fail_silent;
  logic config_fault_set;
  logic config_fault;

  olive_sync_cfg u_cfg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_shadow          (i_shadow),
      .i_shadow_mode     (i_shadow_mode),
      .i_shadow_parity   (i_shadow_parity),
      .i_shadow_written  (i_shadow_written),
      .i_bit_end         (i_bit_end),
      .i_bus_idle        (i_bus_idle),
      .i_spi_busy        (i_spi_busy),
      .i_rx_pending      (i_rx_pending),
      .i_rx_level        (i_rx_level),
      .o_active          (active),
      .o_active_mode     (active_mode),
      .o_derived         (derived),
      .o_mode            (mode),
      .o_sam             (sam),
      .o_run_derived     (run_derived),
      .o_run_mode        (run_mode),
      .o_run_sam         (run_sam),
      .o_pending         (pending),
      .o_shadow_valid    (shadow_valid),
      .o_commit          (commit),
      .o_refused         (refused),
      .o_fail_silent     (fail_silent),
      .o_config_fault_set(config_fault_set),
      .o_config_fault    (config_fault)
  );

  // Observer state: the set in use one clock before, and whether that clock was an idle bit end
  // with an acceptable shadow set (fields in range, SJW <= PHASE_SEG2, stored parity intact)
  logic prev_valid_r;
  timing_t prev_active_r;
  mode_cfg_t prev_mode_r;
  logic prev_idle_end_r;
  logic prev_acceptable_r;
  timing_derived_t prev_run_derived_r;
  op_mode_e prev_run_mode_r;
  logic prev_run_sam_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else begin
      prev_valid_r <= 1'b1;
    end
    prev_active_r <= active;
    prev_mode_r <= active_mode;
    prev_run_derived_r <= run_derived;
    prev_run_mode_r <= run_mode;
    prev_run_sam_r <= run_sam;
    prev_idle_end_r <= i_bit_end && i_bus_idle && !i_spi_busy && !i_rx_pending
        && (i_rx_level == RECESSIVE);
    prev_acceptable_r <= timing_is_legal(
        i_shadow
    ) && mode_cfg_is_legal(
        i_shadow_mode
    ) && (fields_parity(
        i_shadow, i_shadow_mode
    ) == i_shadow_parity);
  end

  logic check;

  fv_armed u_armed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_check(check)
  );

  if ((PROPERTY == "active_changes_at_commit") || (PROPERTY == "all"))
  begin : g_active_changes_at_commit
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!prev_valid_r || ((active == prev_active_r) && (active_mode == prev_mode_r))
                 || (commit && prev_idle_end_r && prev_acceptable_r))
    );
  end

  // The set the timing units run on changes only as the active set does, or to the default set
  // (the parameter set, NORMAL, SAM off) while fail-silent
  localparam timing_derived_t DEFAULT_DERIVED = timing_derive_const(
      DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW
  );

  if ((PROPERTY == "run_set_changes_at_commit_or_fault") || (PROPERTY == "all"))
  begin : g_run_set_changes_at_commit_or_fault
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!prev_valid_r || ((run_derived == prev_run_derived_r) && (run_mode == prev_run_mode_r)
                 && (run_sam == prev_run_sam_r)) || (commit && prev_idle_end_r && prev_acceptable_r)
                 || (fail_silent && (run_derived == DEFAULT_DERIVED) && (run_mode == MODE_NORMAL)
                     && !run_sam))
    );
  end

  if ((PROPERTY == "refused_set_never_active") || (PROPERTY == "all"))
  begin : g_refused_set_never_active
    fv_assert u_check (
        .i_check(check),
        .i_ok   ((active.sjw <= active.phase_seg2) && timing_is_legal(active))
    );
  end

endmodule
