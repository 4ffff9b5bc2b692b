// Shadow-to-active transfer of the configuration: the shadow set's derived values from a sequential
// shift-and-add multiplier and their parity, the legality and parity check, the commit at the end
// of a bit on an idle bus, the parity and plausibility watch on the active set with its fail-silent
// state, and the set the timing units run on (the active set, or the default set while fail-silent).
module olive_sync_cfg
  import olive_sync_pkg::*;
#(
    parameter int PRESCALER  = DEFAULT_PRESCALER,
    parameter int PROP_SEG   = DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = DEFAULT_PHASE_SEG2,
    parameter int SJW        = DEFAULT_SJW
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  timing_t                              i_shadow,
    input  mode_cfg_t                            i_shadow_mode,
    input  logic            [FIELD_PARITY_W-1:0] i_shadow_parity,
    input  logic                                 i_shadow_written,
    input  logic                                 i_bit_end,
    input  logic                                 i_bus_idle,
    input  logic                                 i_spi_busy,
    input  logic                                 i_rx_pending,
    input  logic                                 i_rx_level,
    output timing_t                              o_active,
    output mode_cfg_t                            o_active_mode,
    output timing_derived_t                      o_derived,
    output op_mode_e                             o_mode,
    output logic                                 o_sam,
    output timing_derived_t                      o_run_derived,
    output op_mode_e                             o_run_mode,
    output logic                                 o_run_sam,
    output logic                                 o_pending,
    output logic                                 o_shadow_valid,
    output logic                                 o_commit,
    output logic                                 o_refused,
    output logic                                 o_fail_silent,
    output logic                                 o_config_fault_set,
    output logic                                 o_config_fault
);

  localparam timing_t ACTIVE_RESET = timing_from_ints(
      PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW
  );
  localparam timing_derived_t DERIVED_RESET = timing_derive_const(
      PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW
  );
  localparam logic [FIELD_PARITY_W-1:0] FIELD_PARITY_RESET = fields_parity(
      ACTIVE_RESET, MODE_CFG_RESET
  );
  localparam logic [DERIVED_PARITY_W-1:0] DERIVED_PARITY_RESET = derived_parity(DERIVED_RESET);

  // The default set the timing units run on while fail-silent: the reset values, computed here
  localparam timing_derived_t DERIVED_DEFAULT = DERIVED_RESET;
  localparam op_mode_e MODE_DEFAULT = MODE_NORMAL;
  localparam logic SAM_DEFAULT = 1'b0;

  if (!timing_params_legal(PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW)) begin : g_bad_timing
    $error("olive_sync_cfg: illegal timing parameters");
  end
  if (!timing_plausible(ACTIVE_RESET, MODE_CFG_RESET, DERIVED_RESET)) begin : g_bad_default
    $error("olive_sync_cfg: the default set fails its own plausibility check");
  end

  // One multiplier bit per step, MSB first: acc = 2 x acc + (bit ? multiplicand : 0)
  localparam int MUL_STEPS = FIELD_W;
  localparam int STEP_W = $clog2(MUL_STEPS + 1);
  localparam logic [STEP_W-1:0] STEP_ZERO = '0;
  localparam logic [STEP_W-1:0] STEP_ONE = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_ALL = STEP_W'(MUL_STEPS);
  // 1 + three 8-bit fields fits in FIELD_W + 2 bits, so no multiplicand of a legal set wraps
  localparam int MCAND_W = FIELD_W + 2;
  localparam logic [MCAND_W-1:0] MCAND_ONE = MCAND_W'(1);
  localparam logic [POS_W-1:0] POS_ONE = POS_W'(1);

  // Multiplicands in quanta, taken from the shadow when a computation starts; a product is
  // truncated to POS_W bits, which holds every legal value (at most 65 x 255 = 16 575). An illegal
  // set is never committed, so its products do not matter.
  logic            [         MCAND_W-1:0] mcand_ps1;
  logic            [         MCAND_W-1:0] mcand_sp;
  logic            [         MCAND_W-1:0] mcand_ps1_r;
  logic            [         MCAND_W-1:0] mcand_ps1_nxt;
  logic            [         MCAND_W-1:0] mcand_sp_r;
  logic            [         MCAND_W-1:0] mcand_sp_nxt;
  logic            [         MCAND_W-1:0] mcand_bit_r;
  logic            [         MCAND_W-1:0] mcand_bit_nxt;
  logic            [         MCAND_W-1:0] mcand_sjw_r;
  logic            [         MCAND_W-1:0] mcand_sjw_nxt;

  // Multiplier state
  logic                                   start_r;
  logic            [          STEP_W-1:0] steps_left_r;
  logic            [          STEP_W-1:0] steps_left_nxt;
  logic            [         FIELD_W-1:0] mplier_r;
  logic            [         FIELD_W-1:0] mplier_nxt;
  logic            [           POS_W-1:0] prod_ps1_r;
  logic            [           POS_W-1:0] prod_ps1_nxt;
  logic            [           POS_W-1:0] prod_sp_r;
  logic            [           POS_W-1:0] prod_sp_nxt;
  logic            [           POS_W-1:0] prod_bit_r;
  logic            [           POS_W-1:0] prod_bit_nxt;
  logic            [           POS_W-1:0] prod_sjw_r;
  logic            [           POS_W-1:0] prod_sjw_nxt;
  logic                                   last_step_r;
  logic                                   last_step_nxt;

  // Prepared derived values and their parity, one clock after the last multiplier step
  timing_derived_t                        prepared_r;
  timing_derived_t                        prepared_nxt;
  timing_derived_t                        products;
  logic            [DERIVED_PARITY_W-1:0] prepared_parity_r;
  logic            [DERIVED_PARITY_W-1:0] prepared_parity_nxt;
  logic                                   ready_r;
  logic                                   ready_nxt;

  // Commit
  logic                                   derived_ready;
  logic                                   commit_cond;
  logic                                   shadow_legal;
  logic                                   shadow_timing_ok;
  logic                                   shadow_mode_ok;
  logic            [  FIELD_PARITY_W-1:0] shadow_parity_now;
  logic                                   commit_accept;
  logic                                   pending_r;
  logic                                   pending_nxt;
  logic                                   commit_r;
  logic                                   refused_r;

  // Active set with its parity
  timing_t                                active_r;
  mode_cfg_t                              active_mode_r;
  logic            [  FIELD_PARITY_W-1:0] field_parity_r;
  timing_derived_t                        derived_r;
  logic            [DERIVED_PARITY_W-1:0] derived_parity_r;
  logic            [  FIELD_PARITY_W-1:0] active_parity_now;
  logic            [DERIVED_PARITY_W-1:0] derived_parity_now;
  logic                                   parity_mismatch;
  logic                                   active_plausible;
  logic                                   fault_now;
  logic                                   fail_silent_r;
  logic                                   fail_silent_nxt;
  logic                                   fault_set_r;
  logic                                   fault_set_nxt;

  assign mcand_ps1 = MCAND_ONE + MCAND_W'(i_shadow.prop_seg);
  assign mcand_sp  = mcand_ps1 + MCAND_W'(i_shadow.phase_seg1);

  // A shadow write restarts the multiplier one clock later, when the shadow holds the new
  // values; a write during a computation restarts it. The multiplicands are registered at the
  // start so that each step is one shift and one add.
  always_comb begin
    steps_left_nxt = steps_left_r;
    mplier_nxt = mplier_r;
    mcand_ps1_nxt = mcand_ps1_r;
    mcand_sp_nxt = mcand_sp_r;
    mcand_bit_nxt = mcand_bit_r;
    mcand_sjw_nxt = mcand_sjw_r;
    prod_ps1_nxt = prod_ps1_r;
    prod_sp_nxt = prod_sp_r;
    prod_bit_nxt = prod_bit_r;
    prod_sjw_nxt = prod_sjw_r;
    if (start_r) begin
      steps_left_nxt = STEP_ALL;
      mplier_nxt = i_shadow.prescaler;
      mcand_ps1_nxt = mcand_ps1;
      mcand_sp_nxt = mcand_sp;
      mcand_bit_nxt = mcand_sp + MCAND_W'(i_shadow.phase_seg2);
      mcand_sjw_nxt = MCAND_W'(i_shadow.sjw);
      prod_ps1_nxt = '0;
      prod_sp_nxt = '0;
      prod_bit_nxt = '0;
      prod_sjw_nxt = '0;
    end else if (steps_left_r != STEP_ZERO) begin
      steps_left_nxt = steps_left_r - STEP_ONE;
      mplier_nxt = {mplier_r[FIELD_W-2:0], 1'b0};
      prod_ps1_nxt = {prod_ps1_r[POS_W-2:0], 1'b0};
      prod_sp_nxt = {prod_sp_r[POS_W-2:0], 1'b0};
      prod_bit_nxt = {prod_bit_r[POS_W-2:0], 1'b0};
      prod_sjw_nxt = {prod_sjw_r[POS_W-2:0], 1'b0};
      if (mplier_r[FIELD_W-1]) begin
        prod_ps1_nxt = prod_ps1_nxt + POS_W'(mcand_ps1_r);
        prod_sp_nxt  = prod_sp_nxt + POS_W'(mcand_sp_r);
        prod_bit_nxt = prod_bit_nxt + POS_W'(mcand_bit_r);
        prod_sjw_nxt = prod_sjw_nxt + POS_W'(mcand_sjw_r);
      end
    end
  end

  // The last step completes the products; a restart or a write in that clock cancels it
  assign last_step_nxt = (steps_left_r == STEP_ONE) && !start_r && !i_shadow_written;

  // In the clock after the last step the derived values are assembled from the products and
  // their parity is taken once; both are held until the next write. The triple-sampling
  // positions SP - P and SP - 2P need no products of their own.
  always_comb begin
    products.prescaler = i_shadow.prescaler;
    products.ps1_start = prod_ps1_r;
    products.sp_pos = prod_sp_r;
    products.bit_last = prod_bit_r - POS_ONE;
    products.sjw_clks = prod_sjw_r;
    products.sam_second_pos = prod_sp_r - POS_W'(i_shadow.prescaler);
    products.sam_first_pos = prod_sp_r - POS_W'({i_shadow.prescaler, 1'b0});
  end

  always_comb begin
    prepared_nxt = prepared_r;
    prepared_parity_nxt = prepared_parity_r;
    ready_nxt = ready_r;
    if (last_step_r) begin
      prepared_nxt = products;
      prepared_parity_nxt = derived_parity(products);
      ready_nxt = 1'b1;
    end
    if (i_shadow_written) begin
      ready_nxt = 1'b0;
    end
  end

  // Nothing is ready in the clock of a write either: the shadow is about to change
  assign derived_ready = ready_r && !i_shadow_written;

  // A set is accepted when its fields are in range and the parity stored with each field at its
  // write matches the field as it stands now
  assign shadow_timing_ok = timing_is_legal(i_shadow);
  assign shadow_mode_ok = mode_cfg_is_legal(i_shadow_mode);
  assign shadow_parity_now = fields_parity(i_shadow, i_shadow_mode);
  assign shadow_legal = shadow_timing_ok && shadow_mode_ok &&
      (shadow_parity_now == i_shadow_parity);

  // Commit only between bits on an idle bus, with no SPI frame and no receive edge in progress
  assign commit_cond = pending_r && derived_ready && i_bit_end && i_bus_idle && !i_spi_busy &&
      !i_rx_pending && (i_rx_level == RECESSIVE);
  assign commit_accept = commit_cond && shadow_legal;

  // A write in the decision clock keeps pending: it is for a set not yet checked
  assign pending_nxt = i_shadow_written || (pending_r && !commit_cond);

  // The stored parity bits against the active set, in every clock
  assign active_parity_now = fields_parity(active_r, active_mode_r);
  assign derived_parity_now = derived_parity(derived_r);
  assign parity_mismatch = (active_parity_now != field_parity_r) ||
      (derived_parity_now != derived_parity_r);

  // Parity misses an even number of flips in one value; the plausibility check catches those that
  // break a range, an order or an exact relation. Its result feeds only the fail-silent flop.
  assign active_plausible = timing_plausible(active_r, active_mode_r, derived_r);
  assign fault_now = parity_mismatch || !active_plausible;

  // Fail-silent is entered on a fault and left only by an accepted commit, which replaces the
  // whole active set (the faulty set of the commit clock included); the fault event marks its rise
  assign fail_silent_nxt = !commit_accept && (fail_silent_r || fault_now);
  assign fault_set_nxt = !commit_accept && !fail_silent_r && fault_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      steps_left_r <= STEP_ZERO;
      mplier_r <= '0;
      mcand_ps1_r <= '0;
      mcand_sp_r <= '0;
      mcand_bit_r <= '0;
      mcand_sjw_r <= '0;
      prod_ps1_r <= '0;
      prod_sp_r <= '0;
      prod_bit_r <= '0;
      prod_sjw_r <= '0;
      last_step_r <= 1'b0;
      prepared_r <= DERIVED_RESET;
      prepared_parity_r <= DERIVED_PARITY_RESET;
      ready_r <= 1'b1;
      pending_r <= 1'b0;
      commit_r <= 1'b0;
      refused_r <= 1'b0;
      fail_silent_r <= 1'b0;
      fault_set_r <= 1'b0;
    end else begin
      start_r <= i_shadow_written;
      steps_left_r <= steps_left_nxt;
      mplier_r <= mplier_nxt;
      mcand_ps1_r <= mcand_ps1_nxt;
      mcand_sp_r <= mcand_sp_nxt;
      mcand_bit_r <= mcand_bit_nxt;
      mcand_sjw_r <= mcand_sjw_nxt;
      prod_ps1_r <= prod_ps1_nxt;
      prod_sp_r <= prod_sp_nxt;
      prod_bit_r <= prod_bit_nxt;
      prod_sjw_r <= prod_sjw_nxt;
      last_step_r <= last_step_nxt;
      prepared_r <= prepared_nxt;
      prepared_parity_r <= prepared_parity_nxt;
      ready_r <= ready_nxt;
      pending_r <= pending_nxt;
      commit_r <= commit_accept;
      refused_r <= commit_cond && !shadow_legal;
      fail_silent_r <= fail_silent_nxt;
      fault_set_r <= fault_set_nxt;
    end
  end

  // The active set: plain flops loaded only by an accepted commit, the field parity carried from
  // the shadow and the derived parity as prepared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= ACTIVE_RESET;
      active_mode_r <= MODE_CFG_RESET;
      field_parity_r <= FIELD_PARITY_RESET;
      derived_r <= DERIVED_RESET;
      derived_parity_r <= DERIVED_PARITY_RESET;
    end else if (commit_accept) begin
      active_r <= i_shadow;
      active_mode_r <= i_shadow_mode;
      field_parity_r <= i_shadow_parity;
      derived_r <= prepared_r;
      derived_parity_r <= prepared_parity_r;
    end
  end

  assign o_active = active_r;
  assign o_active_mode = active_mode_r;
  assign o_derived = derived_r;
  assign o_mode = op_mode_e'(active_mode_r.mode[$bits(op_mode_e)-1:0]);
  assign o_sam = active_mode_r.sam[0];
  // Selected by the fail-silent flop, so the checks stay off the per-clock position path; the
  // active flops keep the hit values for the register map
  assign o_run_derived = fail_silent_r ? DERIVED_DEFAULT : derived_r;
  assign o_run_mode = fail_silent_r ? MODE_DEFAULT : o_mode;
  assign o_run_sam = fail_silent_r ? SAM_DEFAULT : o_sam;
  assign o_pending = pending_r;
  assign o_shadow_valid = shadow_legal;
  assign o_commit = commit_r;
  assign o_refused = refused_r;
  assign o_fail_silent = fail_silent_r;
  assign o_config_fault_set = fault_set_r;
  assign o_config_fault = fault_now || fail_silent_r;

  // Assertions

  // Signals used only by the assertions
  logic active_timing_ok;
  logic active_mode_ok;
  logic [DERIVED_PARITY_W-1:0] prepared_parity_now;

  assign active_timing_ok = timing_is_legal(o_active);
  assign active_mode_ok = mode_cfg_is_legal(o_active_mode);
  assign prepared_parity_now = derived_parity(prepared_r);

  // With an intact active set: the set in use is legal, its derived values belong to it, and it
  // changes only by a commit
  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault)
      active_timing_ok && active_mode_ok);

  a_derived_prescaler :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault)
      o_derived.prescaler == o_active.prescaler);

  // Simulation-only reference: the constant-expression products of the active fields
  a_derived_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault)
      o_derived == timing_derive_const(
      int'(o_active.prescaler),
      int'(o_active.prop_seg),
      int'(o_active.phase_seg1),
      int'(o_active.phase_seg2),
      int'(o_active.sjw)
  ));

  a_active_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault) $past(
      i_rst_n
  ) && !$stable(
      {o_active, o_active_mode}
  ) |-> o_commit);

  // Commit and refusal come only from the commit condition, and never together
  a_commit_cond :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_commit |-> $past(
      commit_cond && shadow_legal
  ));

  a_refused_cond :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_refused |-> $past(
      commit_cond && !shadow_legal
  ));

  a_commit_refused_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_refused));

  // A commit loads the shadow set, its stored parity and the prepared values with their parity
  a_commit_takes_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault)
      o_commit |-> (o_active == $past(
      i_shadow
  )) && (o_active_mode == $past(
      i_shadow_mode
  )) && (field_parity_r == $past(
      i_shadow_parity
  )) && (derived_r == $past(
      prepared_r
  )) && (derived_parity_r == $past(
      prepared_parity_r
  )));

  a_refused_keeps_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_config_fault) o_refused |-> $stable(
      {o_active, o_active_mode, derived_r}
  ));

  // Either decision clears pending unless a new write came in the same clock
  a_decision_clears_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_cond && !i_shadow_written |=> !o_pending);

  a_write_sets_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shadow_written |=> o_pending);

  // No decision without a pending write
  a_decision_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_commit || o_refused) |-> $past(
      pending_r
  ));

  // Readiness: nothing is ready in the write clock and the ten clocks after it; with no later
  // write the derived values and their parity are ready from the eleventh
  a_not_ready_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shadow_written |-> !derived_ready ##1 !derived_ready [* 10]);

  a_ready_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shadow_written ##1 !i_shadow_written [* 10] |=> ready_r);

  // The prepared parity belongs to the prepared values
  a_prepared_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> (prepared_parity_r == prepared_parity_now));

  // A commit never loads a set whose fields disagree with their stored parity
  a_commit_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_accept |-> (shadow_parity_now == i_shadow_parity));

  // A mismatch enters fail-silent in the next clock, with the fault event on the rise only
  a_mismatch_fail_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parity_mismatch && !commit_accept |=> o_fail_silent);

  a_fault_set_on_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_config_fault_set == (o_fail_silent && !$past(
      o_fail_silent
  ))));

  // While fail-silent the timing units see the default set, from the clock after the fault
  a_fail_silent_runs_default :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fail_silent |-> (o_run_derived == DERIVED_DEFAULT) && (o_run_mode == MODE_DEFAULT) &&
      (o_run_sam == SAM_DEFAULT));

  a_fault_runs_default :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fault_now && !commit_accept |=> (o_run_derived == DERIVED_DEFAULT) &&
      (o_run_mode == MODE_DEFAULT) && (o_run_sam == SAM_DEFAULT));

  // Outside fail-silent the timing units see the active set
  a_intact_runs_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_fail_silent |-> (o_run_derived == o_derived) && (o_run_mode == o_mode) &&
      (o_run_sam == o_sam));

  // The default set is in use with a bit no longer than the longest legal bit
  a_default_bit_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fail_silent |-> (o_run_derived.bit_last <= POS_LAST_MAX));

  // A set the commit accepted passes the check: it never fires without an upset
  a_commit_plausible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit && !parity_mismatch |-> active_plausible);

  // An accepted commit clears fail-silent and leaves the default set
  a_commit_clears_fail_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_accept |=> !o_fail_silent);

  // Fail-silent is left only by an accepted commit, and a refusal leaves it set
  a_fail_silent_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      o_fail_silent
  ) |-> o_commit);

  a_refused_keeps_fail_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_refused && $past(
      o_fail_silent
  ) |-> o_fail_silent);

  // The step count never passes its start value
  a_ready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_left_r <= STEP_ALL);

  // Strobes are one clock wide
  a_commit_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit);

  a_refused_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_refused |=> !o_refused);

  a_fault_set_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_config_fault_set |=> !o_config_fault_set);

endmodule
