// Formal harness of the bit-timing core: seg_fsm and resync, with free receive, hard-sync-enable
// and transmit-level inputs, and an active set that is either legal and committed only at a bit
// end (ANY_CONFIG = 0) or anything in any clock, as after an upset (ANY_CONFIG = 1).
module fv_sync_core
  import olive_sync_pkg::*;
#(
    parameter string PROPERTY = "",
    parameter bit ANY_CONFIG = 1'b0,
    // Harness limit, below the specification's 255, so that a bit lasts at most 195 clocks
    parameter int PRESCALER_LIMIT = 3,
    // 1: the active set is the default set and never changes
    parameter bit DEFAULT_ONLY = 1'b0
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_rx_fall,
    input logic            i_rx_level,
    input logic            i_hs_enable,
    input logic            i_tx_dominant,
    input logic            i_sam,
    input logic            i_commit,
    input timing_t         i_new_timing,
    input timing_derived_t i_any_derived,
    input logic            i_any_fault
);

  // The longest legal bit: 65 quanta of 255 clocks
  localparam int LONGEST_BIT_LAST = (1 + PROP_SEG_MAX + PHASE_SEG1_MAX + PHASE_SEG2_MAX)
                                  * PRESCALER_MAX - 1;
  localparam int PRESCALER_BITS = $clog2(PRESCALER_LIMIT + 1);

  // Quanta to clocks by shift and add over the few prescaler bits the harness allows
  function automatic logic [POS_W-1:0] to_clocks(input logic [POS_W-1:0] quanta,
                                                 input logic [FIELD_W-1:0] prescaler);
    logic [POS_W-1:0] clocks;
    clocks = '0;
    for (int bit_idx = 0; bit_idx < PRESCALER_BITS; bit_idx++) begin
      if (prescaler[bit_idx]) begin
        clocks = clocks + (quanta << bit_idx);
      end
    end
    return clocks;
  endfunction

  // Derived values of a timing set, written from the specification's segment table
  function automatic timing_derived_t derive(input timing_t timing);
    timing_derived_t derived;
    logic [POS_W-1:0] prop_q;
    logic [POS_W-1:0] ps1_q;
    logic [POS_W-1:0] ps2_q;
    prop_q = POS_W'(timing.prop_seg);
    ps1_q = POS_W'(timing.phase_seg1);
    ps2_q = POS_W'(timing.phase_seg2);
    derived.prescaler = timing.prescaler;
    derived.ps1_start = to_clocks(1 + prop_q, timing.prescaler);
    derived.sp_pos = to_clocks(1 + prop_q + ps1_q, timing.prescaler);
    derived.bit_last = to_clocks(1 + prop_q + ps1_q + ps2_q, timing.prescaler) - 1;
    derived.sjw_clks = to_clocks(POS_W'(timing.sjw), timing.prescaler);
    derived.sam_first_pos = to_clocks(prop_q + ps1_q - 1, timing.prescaler);
    derived.sam_second_pos = to_clocks(prop_q + ps1_q, timing.prescaler);
    return derived;
  endfunction

  // Active set: any legal set at reset, replaced only by a commit at a bit end (cfg commits only
  // with i_bit_end, and only a legal set: both proved on cfg)
  timing_t timing_r;
  timing_derived_t derived;
  logic config_fault;
  logic load_timing;
  logic bit_end;

  assign load_timing = !i_rst_n || (i_commit && bit_end);

  always_ff @(posedge i_clk) begin
    if (load_timing) begin
      timing_r <= i_new_timing;
    end
  end

  fv_assume u_legal_set (
      .i_ok(!load_timing || (timing_is_legal(
          i_new_timing
      ) && (int'(i_new_timing.prescaler) <= PRESCALER_LIMIT)))
  );

  assign derived = ANY_CONFIG ? i_any_derived : DEFAULT_ONLY ? timing_derive_const(
      DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW
  ) : derive(
      timing_r
  );
  assign config_fault = ANY_CONFIG ? i_any_fault : 1'b0;

  // Units under proof
  sync_action_e action;
  logic [POS_W-1:0] position;
  segment_e segment;
  logic sample_now;
  logic sample_value;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic hard_sync;
  logic resync;
  logic limited;
  logic phase_valid;
  logic [PHASE_W-1:0] phase_error;

  olive_sync_seg_fsm u_seg_fsm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_derived     (derived),
      .i_action      (action),
      .i_rx_level    (i_rx_level),
      .i_sam         (i_sam),
      .i_config_fault(config_fault),
      .o_position    (position),
      .o_segment     (segment),
      .o_sample_now  (sample_now),
      .o_sample_value(sample_value),
      .o_bit_end     (bit_end),
      .o_tx_point    (tx_point),
      .o_sample_point(sample_point),
      .o_sampled_bit (sampled_bit)
  );

  olive_sync_resync u_resync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_fall     (i_rx_fall),
      .i_position    (position),
      .i_segment     (segment),
      .i_prev_sample (sampled_bit),
      .i_sample_now  (sample_now),
      .i_hs_enable   (i_hs_enable),
      .i_tx_dominant (i_tx_dominant),
      .i_derived     (derived),
      .i_config_fault(config_fault),
      .o_action      (action),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_limited     (limited),
      .o_phase_valid (phase_valid),
      .o_phase_error (phase_error)
  );

  // Observer state, from the strobes only
  logic prev_valid_r;
  logic [POS_W-1:0] prev_position_r;
  logic [POS_W-1:0] prev_bit_last_r;
  logic [POS_W-1:0] prev_sjw_r;
  logic awaiting_sample_r;
  logic synced_r;
  logic own_late_edge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      awaiting_sample_r <= 1'b0;
      synced_r <= 1'b0;
      own_late_edge_r <= 1'b0;
    end else begin
      prev_valid_r <= 1'b1;
      // A transmit point opens a bit that awaits its sample point
      if (tx_point) begin
        awaiting_sample_r <= 1'b1;
      end else if (sample_point) begin
        awaiting_sample_r <= 1'b0;
      end
      // A synchronization since the last sample point
      if (sample_point) begin
        synced_r <= 1'b0;
      end else if (hard_sync || resync) begin
        synced_r <= 1'b1;
      end
      // An edge with positive phase error (up to and including the sample clock) while the node
      // drives dominant, hard sync not enabled
      own_late_edge_r <= i_rx_fall && i_tx_dominant && !i_hs_enable && (position != '0)
          && (position <= derived.sp_pos);
    end
    prev_position_r <= position;
    prev_bit_last_r <= derived.bit_last;
    prev_sjw_r <= derived.sjw_clks;
  end

  // Correction: the position's offset from the ordinary step, modulo the bit length
  logic [POS_W-1:0] expected_position;
  logic signed [POS_W+1:0] offset;
  logic signed [POS_W+1:0] shift;
  logic signed [POS_W+1:0] bit_length;
  logic correction_ok;

  always_comb begin
    expected_position = (prev_position_r == prev_bit_last_r) ? '0 : prev_position_r + 1'b1;
    bit_length = $signed({2'b00, prev_bit_last_r}) + 1;
    offset = $signed({2'b00, position}) - $signed({2'b00, expected_position});
    shift = (offset < 0) ? offset + bit_length : offset;
    correction_ok = (shift <= $signed({2'b00, prev_sjw_r})) ||
        (shift >= bit_length - $signed({2'b00, prev_sjw_r}));
  end

  // Checks run from the first reset on
  logic check;

  fv_armed u_armed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_check(check)
  );

  // Induction invariants, asserted in every task of the legal-set harness: the set in use is
  // legal, the prescaler count and the segment agree with the position, and the observers agree
  // with the units' own state one clock later
  logic awaiting_now_r;
  logic awaiting_now_d_r;
  logic unit_synced_d_r;
  logic segment_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awaiting_now_r <= 1'b0;
    end else if (u_seg_fsm.bit_start) begin
      awaiting_now_r <= 1'b1;
    end else if (sample_now) begin
      awaiting_now_r <= 1'b0;
    end
    awaiting_now_d_r <= awaiting_now_r;
    unit_synced_d_r  <= u_resync.synced_r;
  end

  always_comb begin
    case (segment)
      SEG_SYNC: segment_ok = (POS_W'(u_seg_fsm.quantum_count_r) == position);
      SEG_PROP: segment_ok = (position < derived.ps1_start);
      SEG_PHASE1: segment_ok = (position <= derived.sp_pos);
      default: segment_ok = (position > derived.sp_pos);
    endcase
  end

  if (!ANY_CONFIG && (PROPERTY != "")) begin : g_invariants
    fv_assert u_legal (
        .i_check(check),
        .i_ok(DEFAULT_ONLY || (timing_is_legal(
            timing_r
        ) && (int'(timing_r.prescaler) <= PRESCALER_LIMIT)))
    );
    fv_assert u_position (
        .i_check(check),
        .i_ok   (position <= derived.bit_last)
    );
    fv_assert u_quantum_count (
        .i_check(check),
        .i_ok   (u_seg_fsm.quantum_count_r < derived.prescaler)
    );
    fv_assert u_segment (
        .i_check(check),
        .i_ok   (segment_ok)
    );
    fv_assert u_awaiting (
        .i_check(check),
        .i_ok    ((awaiting_now_r == ((segment != SEG_PHASE2) && (position != '0)))
                 && (!prev_valid_r || (awaiting_sample_r == awaiting_now_d_r)))
    );
    fv_assert u_synced (
        .i_check(check),
        .i_ok   (!prev_valid_r || (synced_r == unit_synced_d_r))
    );
  end

  // Any set: a position beyond the longest legal bit comes only from a shortening, which is a
  // synchronization, so the next clock has no action and ends the bit
  logic prev_beyond_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_beyond_r <= 1'b0;
    end else begin
      prev_beyond_r <= (int'(position) > LONGEST_BIT_LAST);
    end
  end

  if (ANY_CONFIG && (PROPERTY == "position_beyond_longest_ends")) begin : g_any_invariants
    fv_assert u_beyond_synced (
        .i_check(check),
        .i_ok   ((int'(position) <= LONGEST_BIT_LAST) || u_resync.synced_r)
    );
  end

  // Properties
  if ((PROPERTY == "position_beyond_longest_ends") || (PROPERTY == "all"))
  begin : g_position_beyond_longest_ends
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!prev_beyond_r || (position == '0))
    );
  end

  if ((PROPERTY == "position_within_bit") || (PROPERTY == "all")) begin : g_position_within_bit
    fv_assert u_check (
        .i_check(check),
        .i_ok   (position <= derived.bit_last)
    );
  end

  if ((PROPERTY == "position_within_longest_bit") || (PROPERTY == "all"))
  begin : g_position_within_longest_bit
    fv_assert u_check (
        .i_check(check),
        .i_ok   (int'(position) <= LONGEST_BIT_LAST)
    );
  end

  if ((PROPERTY == "tx_sample_alternate") || (PROPERTY == "all")) begin : g_tx_sample_alternate
    fv_assert u_check (
        .i_check(check),
        .i_ok    (!(tx_point && (awaiting_sample_r || sample_point))
                 && !(sample_point && !awaiting_sample_r))
    );
  end

  if ((PROPERTY == "correction_within_sjw") || (PROPERTY == "all")) begin : g_correction_within_sjw
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!prev_valid_r || hard_sync || correction_ok)
    );
  end

  if ((PROPERTY == "one_sync_per_interval") || (PROPERTY == "all")) begin : g_one_sync_per_interval
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!((hard_sync || resync) && synced_r))
    );
  end

  if ((PROPERTY == "transmitter_rule") || (PROPERTY == "all")) begin : g_transmitter_rule
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!(own_late_edge_r && resync))
    );
  end

endmodule
