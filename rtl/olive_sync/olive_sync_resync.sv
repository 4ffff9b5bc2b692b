// olive_sync resynchronization: edge eligibility, phase error at clock resolution, hard sync or
// resync decision with the SJW limit, and the registered synchronization strobes.
module olive_sync_resync
  import olive_sync_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_rx_fall,
    input  logic            [  POS_W-1:0] i_position,
    input  segment_e                      i_segment,
    input  logic                          i_prev_sample,
    input  logic                          i_sample_now,
    input  logic                          i_hs_enable,
    input  logic                          i_tx_dominant,
    // Only the bit length and SJWP enter the decision; the other fields are seg_fsm's
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_derived_t               i_derived,
    /* verilator lint_on UNUSEDSIGNAL */
    // A parity mismatch or fail-silent: disables the checks that assume an intact active set
    input  logic                          i_config_fault,
    output sync_action_e                  o_action,
    output logic                          o_hard_sync,
    output logic                          o_resync,
    output logic                          o_limited,
    output logic                          o_phase_valid,
    output logic            [PHASE_W-1:0] o_phase_error
);

  localparam logic [POS_W-1:0] POS_ZERO = '0;

  // Registered state
  logic synced_r;
  logic synced_nxt;
  logic hard_sync_r;
  logic hard_sync_nxt;
  logic resync_r;
  logic resync_nxt;
  logic limited_r;
  logic limited_nxt;
  logic phase_valid_r;
  logic phase_valid_nxt;
  logic [PHASE_W-1:0] phase_error_r;
  logic [PHASE_W-1:0] phase_error_nxt;

  // Edge-clock decode
  logic eligible;
  logic late_edge;
  logic late_full;
  logic early_full;
  logic [POS_W-1:0] distance_to_end;
  logic [PHASE_W-1:0] edge_phase_error;
  sync_action_e action;

  // Phase error by subtraction and compare only. Late: e = c. Early: e = c - N, and with
  // d = (N - 1) - c the two's complement of -(d + 1) is the bitwise inverse of d.
  always_comb begin
    late_edge = (i_segment != SEG_PHASE2);
    late_full = (i_position <= i_derived.sjw_clks);
    distance_to_end = i_derived.bit_last - i_position;
    // -e = d + 1 <= SJWP
    early_full = (distance_to_end < i_derived.sjw_clks);
    edge_phase_error = late_edge ? PHASE_W'(i_position) : ~PHASE_W'(distance_to_end);
  end

  // Eligibility and the action table
  always_comb begin
    eligible = i_rx_fall && (i_prev_sample == RECESSIVE) && !synced_r;
    action   = ACT_NONE;
    if (eligible) begin
      if (i_hs_enable) begin
        // The transmitter rule never blocks a hard sync: a transmitter syncs on its own SOF echo
        action = late_edge ? ACT_RESTART : ACT_NEW_BIT;
      end else if (late_edge) begin
        // e = 0 needs no correction; a late edge while driving dominant is the node's own echo
        if ((i_position == POS_ZERO) || i_tx_dominant) begin
          action = ACT_NONE;
        end else if (late_full) begin
          action = ACT_RESTART;
        end else begin
          action = ACT_LENGTHEN;
        end
      end else if (early_full) begin
        action = ACT_NEW_BIT;
      end else begin
        action = ACT_SHORTEN;
      end
    end
  end

  // Registered strobes of the edge clock's decision
  always_comb begin
    hard_sync_nxt = eligible && i_hs_enable;
    // Every eligible edge that is not a hard sync is measured, corrected or not
    phase_valid_nxt = eligible && !i_hs_enable;
    resync_nxt = phase_valid_nxt && (action != ACT_NONE);
    limited_nxt = (action == ACT_LENGTHEN) || (action == ACT_SHORTEN);
    phase_error_nxt = phase_valid_nxt ? edge_phase_error : phase_error_r;
    // One synchronization per sample-point interval; the sample clock re-arms. A clock with an
    // action never takes its sample, so the set has nothing to race with.
    if (action != ACT_NONE) begin
      synced_nxt = 1'b1;
    end else if (i_sample_now) begin
      synced_nxt = 1'b0;
    end else begin
      synced_nxt = synced_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r <= 1'b0;
      hard_sync_r <= 1'b0;
      resync_r <= 1'b0;
      limited_r <= 1'b0;
      phase_valid_r <= 1'b0;
      phase_error_r <= '0;
    end else begin
      synced_r <= synced_nxt;
      hard_sync_r <= hard_sync_nxt;
      resync_r <= resync_nxt;
      limited_r <= limited_nxt;
      phase_valid_r <= phase_valid_nxt;
      phase_error_r <= phase_error_nxt;
    end
  end

  assign o_action = action;
  assign o_hard_sync = hard_sync_r;
  assign o_resync = resync_r;
  assign o_limited = limited_r;
  assign o_phase_valid = phase_valid_r;
  assign o_phase_error = phase_error_r;

  // Assertions
`ifndef SYNTHESIS
  logic [PHASE_W-1:0] phase_magnitude;
  logic [PHASE_W-1:0] sjw_wide;
  assign phase_magnitude = phase_error_r[PHASE_W-1] ? (~phase_error_r + 1'b1) : phase_error_r;
  assign sjw_wide = PHASE_W'(i_derived.sjw_clks);

  a_rx_fall_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_fall |=> !i_rx_fall)
  else $error("resync: rx_fall wider than one clock");

  a_action_needs_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rx_fall |-> (action == ACT_NONE))
  else $error("resync: action without an edge");

  a_one_sync_per_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (action != ACT_NONE) |-> !synced_r)
  else $error("resync: second synchronization before a sample point");

  // Needs the sample clock inside PHASE_SEG1, which a corrupted active set can break
  a_sync_defers_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (action != ACT_NONE) |-> !i_sample_now)
  else $error("resync: a synchronization in a clock that takes its sample");

  a_transmitter_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_dominant && late_edge && !i_hs_enable |-> (action == ACT_NONE))
  else $error("resync: late edge corrected while driving dominant");

  a_position_zero_no_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_position == POS_ZERO) && !i_hs_enable |-> (action == ACT_NONE))
  else $error("resync: correction of an edge at position 0");

  a_hard_sync_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hard_sync_r |=> !hard_sync_r)
  else $error("resync: hard sync wider than one clock");

  a_resync_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resync_r |=> !resync_r)
  else $error("resync: resync wider than one clock");

  a_limited_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limited_r |=> !limited_r)
  else $error("resync: limited wider than one clock");

  a_phase_valid_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_valid_r |=> !phase_valid_r)
  else $error("resync: phase valid wider than one clock");

  a_sync_kinds_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hard_sync_r && resync_r))
  else $error("resync: hard sync and resync together");

  a_limited_is_resync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limited_r |-> resync_r)
  else $error("resync: limited without resync");

  a_resync_measured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resync_r |-> phase_valid_r && (phase_error_r != '0))
  else $error("resync: resync without a non-zero phase error");

  a_hard_sync_unmeasured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hard_sync_r |-> !phase_valid_r)
  else $error("resync: hard sync reported as a phase error");

  // The SJWP bounds hold only for an intact active set
  a_full_within_sjw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    resync_r && !limited_r |-> (phase_magnitude <= $past(
      sjw_wide
  )))
  else $error("resync: full correction above SJWP");

  a_limited_beyond_sjw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    limited_r |-> (phase_magnitude > $past(
      sjw_wide
  )))
  else $error("resync: limited correction within SJWP");
`endif

endmodule
