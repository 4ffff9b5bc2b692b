// Reference model of the olive_sync bit-timing core (seg_fsm with resync), written from the
// specification's bit timing, action table, triple sampling and bit interface. Same inputs as
// the two units together; predicts every output of both, clock by clock, in integer arithmetic.
module olive_sync_timing_model
  import olive_sync_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  timing_derived_t               i_derived,
    input  logic                          i_rx_level,
    input  logic                          i_rx_fall,
    input  logic                          i_hs_enable,
    input  logic                          i_tx_dominant,
    input  logic                          i_sam,
    output sync_action_e                  o_action,
    output logic            [  POS_W-1:0] o_position,
    output segment_e                      o_segment,
    output logic                          o_sample_now,
    output logic                          o_sample_value,
    output logic                          o_bit_end,
    output logic                          o_tx_point,
    output logic                          o_sample_point,
    output logic                          o_sampled_bit,
    output logic                          o_hard_sync,
    output logic                          o_resync,
    output logic                          o_limited,
    output logic                          o_phase_valid,
    output logic            [PHASE_W-1:0] o_phase_error,
    // Bench visibility: next position, eligibility, phase error of this clock's edge, and the
    // synchronized flag
    output logic            [  POS_W-1:0] o_position_nxt,
    output logic                          o_eligible,
    output logic            [PHASE_W-1:0] o_edge_error,
    output logic                          o_synced,
    // Bench visibility of triple sampling: the marks, and in the sample clock whether the
    // majority was taken over three samples and whether it differs from the level alone
    output logic                          o_first_taken,
    output logic                          o_second_taken,
    output logic                          o_majority_used,
    output logic                          o_majority_differs
);

  // Segment that a position belongs to in the forward run of a bit. The sample clock itself is
  // still PHASE_SEG1: "before the sample point" includes it.
  function automatic segment_e segment_at(input int position, input int quantum_clks,
                                          input int prop_end, input int sample_pos);
    if (position < quantum_clks) return SEG_SYNC;
    if (position < prop_end) return SEG_PROP;
    if (position <= sample_pos) return SEG_PHASE1;
    return SEG_PHASE2;
  endfunction

  // Registered state
  logic [POS_W-1:0] position_r;
  segment_e segment_r;
  logic tx_point_r;
  logic sample_point_r;
  logic sampled_bit_r;
  logic hard_sync_r;
  logic resync_r;
  logic limited_r;
  logic phase_valid_r;
  logic [PHASE_W-1:0] phase_error_r;
  logic synced_r;
  // Triple sampling: the first and second samples and their marks
  logic first_taken_r;
  logic first_value_r;
  logic second_taken_r;
  logic second_value_r;

  // Timing of the active set, in clocks
  int quantum_clks;
  int prop_end;
  int sample_pos;
  int bit_last;
  int bit_len;
  int sjw_limit;
  int first_pos;
  int second_pos;

  // Decision of this clock
  int position_now;
  int phase_error_now;
  int position_nxt;
  logic before_sample_point;
  logic edge_eligible;
  sync_action_e action_now;
  logic sample_now;
  logic sample_value;
  logic majority_used;
  logic majority_value;
  logic bit_end;
  logic bit_start;
  logic restarts_bit;
  segment_e segment_target;
  segment_e segment_nxt;

  always_comb begin
    quantum_clks = int'(i_derived.prescaler);
    prop_end = int'(i_derived.ps1_start);
    sample_pos = int'(i_derived.sp_pos);
    bit_last = int'(i_derived.bit_last);
    bit_len = bit_last + 1;
    sjw_limit = int'(i_derived.sjw_clks);
    first_pos = int'(i_derived.sam_first_pos);
    second_pos = int'(i_derived.sam_second_pos);

    position_now = int'(position_r);
    before_sample_point = (segment_r != SEG_PHASE2);
    // Late edge: e = c; early edge: e = c - N
    phase_error_now = before_sample_point ? position_now : position_now - bit_len;
    edge_eligible = i_rx_fall && (sampled_bit_r == RECESSIVE) && !synced_r;

    action_now = ACT_NONE;
    if (edge_eligible) begin
      if (i_hs_enable) begin
        action_now = before_sample_point ? ACT_RESTART : ACT_NEW_BIT;
      end else if (before_sample_point) begin
        if ((phase_error_now == 0) || i_tx_dominant) action_now = ACT_NONE;
        else if (phase_error_now <= sjw_limit) action_now = ACT_RESTART;
        else action_now = ACT_LENGTHEN;
      end else begin
        if (-phase_error_now <= sjw_limit) action_now = ACT_NEW_BIT;
        else action_now = ACT_SHORTEN;
      end
    end

    // A synchronization in the sample clock postpones the sample to the corrected position
    sample_now = (position_now == sample_pos) && (action_now == ACT_NONE);
    // Majority of three when both earlier samples are marked; a missing one leaves the level
    majority_used = i_sam && first_taken_r && second_taken_r;
    majority_value = (first_value_r & second_value_r) | (first_value_r & i_rx_level)
        | (second_value_r & i_rx_level);
    sample_value = majority_used ? majority_value : i_rx_level;
    bit_end = (position_now == bit_last) && (action_now == ACT_NONE);
    // The transmit point is the first clock of each bit, or the edge clock of a new bit
    bit_start = (position_now == 0) || (action_now == ACT_NEW_BIT);

    case (action_now)
      ACT_RESTART, ACT_NEW_BIT: position_nxt = 1;
      ACT_LENGTHEN: position_nxt = position_now + 1 - sjw_limit;
      ACT_SHORTEN: begin
        position_nxt = position_now + 1 + sjw_limit;
        if (position_nxt == bit_len) position_nxt = 0;
      end
      default: position_nxt = (position_now == bit_last) ? 0 : position_now + 1;
    endcase

    // The segment runs forward only; it goes back to SYNC_SEG only when the bit (re)starts
    restarts_bit = (action_now == ACT_RESTART) || (action_now == ACT_NEW_BIT)
        || (position_nxt == 0);
    segment_target = segment_at(position_nxt, quantum_clks, prop_end, sample_pos);
    if (restarts_bit || (int'(segment_target) > int'(segment_r))) segment_nxt = segment_target;
    else segment_nxt = segment_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      segment_r <= SEG_SYNC;
      tx_point_r <= 1'b0;
      sample_point_r <= 1'b0;
      sampled_bit_r <= RECESSIVE;
      hard_sync_r <= 1'b0;
      resync_r <= 1'b0;
      limited_r <= 1'b0;
      phase_valid_r <= 1'b0;
      phase_error_r <= '0;
      synced_r <= 1'b0;
      first_taken_r <= 1'b0;
      first_value_r <= RECESSIVE;
      second_taken_r <= 1'b0;
      second_value_r <= RECESSIVE;
    end else begin
      position_r <= POS_W'(position_nxt);
      segment_r <= segment_nxt;
      tx_point_r <= bit_start;
      sample_point_r <= sample_now;
      if (sample_now) sampled_bit_r <= sample_value;
      hard_sync_r <= edge_eligible && i_hs_enable;
      resync_r <= !i_hs_enable && (action_now != ACT_NONE);
      limited_r <= (action_now == ACT_LENGTHEN) || (action_now == ACT_SHORTEN);
      phase_valid_r <= edge_eligible && !i_hs_enable;
      if (edge_eligible && !i_hs_enable) phase_error_r <= PHASE_W'(phase_error_now);
      if (action_now != ACT_NONE) synced_r <= 1'b1;
      else if (sample_now) synced_r <= 1'b0;
      // A synchronization discards the samples taken so far; the sample clock uses them up
      if ((action_now != ACT_NONE) || sample_now) begin
        first_taken_r  <= 1'b0;
        second_taken_r <= 1'b0;
      end else begin
        if (position_now == first_pos) begin
          first_taken_r <= 1'b1;
          first_value_r <= i_rx_level;
        end
        if (position_now == second_pos) begin
          second_taken_r <= 1'b1;
          second_value_r <= i_rx_level;
        end
      end
    end
  end

  assign o_action = action_now;
  assign o_position = position_r;
  assign o_segment = segment_r;
  assign o_sample_now = sample_now;
  assign o_sample_value = sample_value;
  assign o_first_taken = first_taken_r;
  assign o_second_taken = second_taken_r;
  assign o_majority_used = sample_now && majority_used;
  assign o_majority_differs = sample_now && majority_used && (majority_value != i_rx_level);
  assign o_bit_end = bit_end;
  assign o_tx_point = tx_point_r;
  assign o_sample_point = sample_point_r;
  assign o_sampled_bit = sampled_bit_r;
  assign o_hard_sync = hard_sync_r;
  assign o_resync = resync_r;
  assign o_limited = limited_r;
  assign o_phase_valid = phase_valid_r;
  assign o_phase_error = phase_error_r;
  assign o_position_nxt = i_rst_n ? POS_W'(position_nxt) : '0;
  assign o_eligible = edge_eligible;
  assign o_edge_error = PHASE_W'(phase_error_now);
  assign o_synced = synced_r;

  // Model invariants: the position stays inside the bit, one strobe kind per clock
  a_position_in_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(position_r) <= bit_last)
  else $error("ERROR model position %0d beyond bit_last %0d", position_r, bit_last);
  a_strobes_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tx_point_r && sample_point_r))
  else $error("ERROR model transmit and sample point in the same clock");
  a_marks_before_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (first_taken_r || second_taken_r) |-> (segment_r != SEG_PHASE2))
  else $error("ERROR model a triple-sampling mark set after the sample point");
  a_restart_position_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((action_now == ACT_RESTART) || (action_now == ACT_NEW_BIT)) |=> (position_r == POS_W'(1)))
  else $error("ERROR model position after a restart is not 1");

endmodule
