// olive_sync segment state machine: position in the bit, prescaler count, segment state,
// sample and transmit points, triple sampling and the sampled bit. Applies the synchronization
// action that resync decides in the edge clock.
module olive_sync_seg_fsm
  import olive_sync_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  timing_derived_t             i_derived,
    input  sync_action_e                i_action,
    input  logic                        i_rx_level,
    input  logic                        i_sam,
    // A parity mismatch or fail-silent: disables the checks that assume an intact active set
    input  logic                        i_config_fault,
    output logic            [POS_W-1:0] o_position,
    output segment_e                    o_segment,
    output logic                        o_sample_now,
    output logic                        o_sample_value,
    output logic                        o_bit_end,
    output logic                        o_tx_point,
    output logic                        o_sample_point,
    output logic                        o_sampled_bit
);

  localparam logic [POS_W-1:0] POS_ZERO = '0;
  localparam logic [POS_W-1:0] POS_ONE = POS_W'(1);
  localparam logic [FIELD_W-1:0] COUNT_ZERO = '0;
  localparam logic [FIELD_W-1:0] COUNT_ONE = FIELD_W'(1);

  // Registered state
  logic [POS_W-1:0] position_r;
  logic [POS_W-1:0] position_nxt;
  segment_e segment_r;
  segment_e segment_nxt;
  logic [FIELD_W-1:0] quantum_count_r;
  logic [FIELD_W-1:0] quantum_count_nxt;
  logic tx_point_r;
  logic sample_point_r;
  logic sampled_bit_r;
  logic sampled_bit_nxt;
  // Triple sampling: the two earlier samples and their taken marks
  logic first_sample_r;
  logic first_sample_nxt;
  logic first_taken_r;
  logic first_taken_nxt;
  logic second_sample_r;
  logic second_sample_nxt;
  logic second_taken_r;
  logic second_taken_nxt;

  // Per-clock decode
  logic [POS_W-1:0] position_inc;
  logic [POS_W-1:0] lengthen_position;
  logic [POS_W-1:0] shorten_sum;
  logic [POS_W-1:0] shorten_position;
  logic [FIELD_W-1:0] quantum_count_inc;
  logic [FIELD_W-1:0] count_after_zero;
  logic at_bit_last;
  logic shorten_to_zero;
  logic realign;
  logic sample_blocked;
  logic sample_now;
  logic bit_start;
  logic bit_end;
  logic prescaler_is_one;
  logic quantum_last;
  logic at_first_pos;
  logic at_second_pos;
  logic marks_clear;
  logic both_taken;
  logic sample_majority;
  logic sample_value;
  segment_e segment_advanced;

  // Position arithmetic: every candidate next position is computed in parallel from the current
  // position, so the action from resync only drives the final mux.
  always_comb begin
    position_inc = position_r + POS_ONE;
    lengthen_position = position_inc - i_derived.sjw_clks;
    shorten_sum = position_r + i_derived.sjw_clks;
    // c + 1 + SJWP equals N exactly when c + SJWP equals N - 1: the shortened bit ends here
    shorten_to_zero = (shorten_sum == i_derived.bit_last);
    shorten_position = shorten_to_zero ? POS_ZERO : (position_inc + i_derived.sjw_clks);
    // Bounded compares: with a legal set they equal the exact ones, and with any other value a
    // bit still ends, at bit_last or at the last clock of the longest legal bit
    at_bit_last = (position_r >= i_derived.bit_last) || (position_r >= POS_LAST_MAX);
    quantum_count_inc = quantum_count_r + COUNT_ONE;
    quantum_last = (quantum_count_inc >= i_derived.prescaler);
    prescaler_is_one = (i_derived.prescaler == COUNT_ONE);
    // The clock after a realigned position 0 is the second clock of its quantum
    count_after_zero = prescaler_is_one ? COUNT_ZERO : COUNT_ONE;
  end

  // Strobes of this clock
  always_comb begin
    // ACT_RESTART and ACT_NEW_BIT make the edge clock position 0
    realign = (i_action == ACT_RESTART) || (i_action == ACT_NEW_BIT);
    // An edge in the sample clock that moves the bit defers the sample to the corrected position
    sample_blocked = (i_action == ACT_RESTART) || (i_action == ACT_LENGTHEN);
    sample_now = (position_r == i_derived.sp_pos) && !sample_blocked;
    // A restart keeps the bit (no second transmit point); a new bit starts at the edge clock
    bit_start = (position_r == POS_ZERO) || (i_action == ACT_NEW_BIT);
    bit_end = at_bit_last && (i_action == ACT_NONE);
    sampled_bit_nxt = sample_now ? sample_value : sampled_bit_r;
  end

  // Triple sampling. The earlier samples are taken only in a clock without a synchronization;
  // every synchronization discards them (the positions come again in the corrected timing) and
  // every sample clock that takes its sample uses them up. The position compares need only the
  // flops, so the action from resync drives the last gate alone.
  always_comb begin
    at_first_pos = (position_r == i_derived.sam_first_pos);
    at_second_pos = (position_r == i_derived.sam_second_pos);
    marks_clear = (i_action != ACT_NONE) || sample_now;
    first_taken_nxt = first_taken_r;
    first_sample_nxt = first_sample_r;
    second_taken_nxt = second_taken_r;
    second_sample_nxt = second_sample_r;
    if (marks_clear) begin
      first_taken_nxt  = 1'b0;
      second_taken_nxt = 1'b0;
    end else begin
      if (at_first_pos) begin
        first_taken_nxt  = 1'b1;
        first_sample_nxt = i_rx_level;
      end
      if (at_second_pos) begin
        second_taken_nxt  = 1'b1;
        second_sample_nxt = i_rx_level;
      end
    end
  end

  // Majority of three when both earlier samples are there; with one missing the majority of the
  // other two and the sample-clock level counted twice is that level
  always_comb begin
    both_taken = first_taken_r && second_taken_r;
    sample_majority = (first_sample_r && second_sample_r) || (first_sample_r && i_rx_level)
                    || (second_sample_r && i_rx_level);
    sample_value = (i_sam && both_taken) ? sample_majority : i_rx_level;
  end

  // Forward-only segment progress for an ordinary position step
  always_comb begin
    segment_advanced = segment_r;
    case (segment_r)
      // SYNC_SEG is one quantum: its last clock is the last clock of the first quantum
      SEG_SYNC: begin
        if (quantum_last) begin
          segment_advanced = SEG_PROP;
        end
      end
      SEG_PROP: begin
        if (position_inc == i_derived.ps1_start) begin
          segment_advanced = SEG_PHASE1;
        end
      end
      SEG_PHASE1: begin
        if (sample_now) begin
          segment_advanced = SEG_PHASE2;
        end
      end
      default: begin
        segment_advanced = segment_r;
      end
    endcase
  end

  // Apply the action at the end of the edge clock. A limited correction moves the position by
  // SJWP, a whole number of quanta, so the prescaler count runs on and the segment holds.
  always_comb begin
    position_nxt = position_inc;
    segment_nxt = segment_r;
    quantum_count_nxt = quantum_last ? COUNT_ZERO : quantum_count_inc;
    case (i_action)
      ACT_RESTART, ACT_NEW_BIT: begin
        position_nxt = POS_ONE;
        segment_nxt = prescaler_is_one ? SEG_PROP : SEG_SYNC;
        quantum_count_nxt = count_after_zero;
      end
      ACT_LENGTHEN: begin
        position_nxt = lengthen_position;
      end
      ACT_SHORTEN: begin
        position_nxt = shorten_position;
        if (shorten_to_zero) begin
          segment_nxt = SEG_SYNC;
          quantum_count_nxt = COUNT_ZERO;
        end
      end
      default: begin
        if (at_bit_last) begin
          position_nxt = POS_ZERO;
          segment_nxt = SEG_SYNC;
          quantum_count_nxt = COUNT_ZERO;
        end else begin
          segment_nxt = segment_advanced;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= POS_ZERO;
      segment_r <= SEG_SYNC;
      quantum_count_r <= COUNT_ZERO;
      tx_point_r <= 1'b0;
      sample_point_r <= 1'b0;
      sampled_bit_r <= RECESSIVE;
      first_taken_r <= 1'b0;
      second_taken_r <= 1'b0;
      first_sample_r <= RECESSIVE;
      second_sample_r <= RECESSIVE;
    end else begin
      position_r <= position_nxt;
      segment_r <= segment_nxt;
      quantum_count_r <= quantum_count_nxt;
      tx_point_r <= bit_start;
      sample_point_r <= sample_now;
      sampled_bit_r <= sampled_bit_nxt;
      first_taken_r <= first_taken_nxt;
      second_taken_r <= second_taken_nxt;
      first_sample_r <= first_sample_nxt;
      second_sample_r <= second_sample_nxt;
    end
  end

  assign o_position = position_r;
  assign o_segment = segment_r;
  assign o_sample_now = sample_now;
  assign o_sample_value = sample_value;
  assign o_bit_end = bit_end;
  assign o_tx_point = tx_point_r;
  assign o_sample_point = sample_point_r;
  assign o_sampled_bit = sampled_bit_r;

  // Assertions
`ifndef SYNTHESIS
  // Alternation tracker: set by a transmit point, cleared by the sample clock of that bit
  logic awaiting_sample_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awaiting_sample_r <= 1'b0;
    end else if (i_config_fault) begin
      // A corrupted set may skip sample points; the history restarts with the repaired set
      awaiting_sample_r <= 1'b0;
    end else if (bit_start) begin
      awaiting_sample_r <= 1'b1;
    end else if (sample_now) begin
      awaiting_sample_r <= 1'b0;
    end
  end

  // Clocks since the bit started, for the bound on the bit length: a realign makes the edge clock
  // position 0, so the clock after it is the second of the bit
  localparam int BIT_CLOCKS_W = POS_W + 1;
  localparam int LENGTHEN_CLKS_MAX = SJW_MAX * PRESCALER_MAX;
  logic [BIT_CLOCKS_W-1:0] bit_clocks_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_clocks_r <= '0;
    end else if (realign) begin
      bit_clocks_r <= BIT_CLOCKS_W'(1);
    end else if (position_nxt == POS_ZERO) begin
      bit_clocks_r <= '0;
    end else if (bit_clocks_r != '1) begin
      bit_clocks_r <= bit_clocks_r + BIT_CLOCKS_W'(1);
    end
  end

  // A position at or beyond the last clock of the longest legal bit ends the bit, whatever the
  // derived values hold
  a_bit_end_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (position_r >= POS_LAST_MAX) && (i_action == ACT_NONE) |=> position_r == POS_ZERO)
  else $error("seg_fsm: the bit runs beyond the longest legal bit");

  // Only a shortening computed from hit values can step past that clock, and the next step ends
  // the bit
  a_position_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (position_r > POS_LAST_MAX) |-> $past(
      i_action == ACT_SHORTEN
  ))
  else $error("seg_fsm: position beyond the longest legal bit");

  // A bit is never longer than the longest legal bit and one legal lengthening
  a_bit_length_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    int'(bit_clocks_r) < BIT_CLKS_MAX + LENGTHEN_CLKS_MAX)
  else $error("seg_fsm: bit longer than the longest legal bit");

  // A prescaler count whose next value reaches the prescaler ends the quantum
  a_quantum_end_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_NONE) && !at_bit_last && (quantum_count_inc >= i_derived.prescaler)
    |=> quantum_count_r == COUNT_ZERO)
  else $error("seg_fsm: quantum not ended at the prescaler");

  a_position_below_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    position_r <= i_derived.bit_last)
  else $error("seg_fsm: position beyond the bit length");

  a_step_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (i_action == ACT_NONE) && !at_bit_last |=> int'(position_r) == int'($past(
      position_r
  )) + 1)
  else $error("seg_fsm: ordinary step is not +1");

  a_step_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_NONE) && at_bit_last |=> position_r == POS_ZERO)
  else $error("seg_fsm: no wrap after the last clock of the bit");

  a_step_realign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign |=> position_r == POS_ONE)
  else $error("seg_fsm: restart or new bit not followed by position 1");

  a_step_lengthen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (i_action == ACT_LENGTHEN) |=> int'(position_r) == int'($past(
      position_r
  )) + 1 - int'($past(
      i_derived.sjw_clks
  )))
  else $error("seg_fsm: lengthening is not exactly SJWP");

  a_step_shorten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (i_action == ACT_SHORTEN) |=> (int'(position_r) == int'($past(
      position_r
  )) + 1 + int'($past(
      i_derived.sjw_clks
  ))) || ((position_r == POS_ZERO) && $past(
      shorten_to_zero
  )))
  else $error("seg_fsm: shortening is not exactly SJWP");

  // The action table's preconditions, seen from the applying side
  a_lengthen_before_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_LENGTHEN) |-> (segment_r != SEG_PHASE2) && (position_r > i_derived.sjw_clks))
  else $error("seg_fsm: lengthening outside a late edge beyond SJWP");

  a_restart_before_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_RESTART) |-> (segment_r != SEG_PHASE2))
  else $error("seg_fsm: restart after the sample point");

  a_new_bit_after_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_NEW_BIT) |-> (segment_r == SEG_PHASE2))
  else $error("seg_fsm: new bit before the sample point");

  a_shorten_after_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (i_action == ACT_SHORTEN) |-> (segment_r == SEG_PHASE2)
      && (int'(shorten_sum) <= int'(i_derived.bit_last)))
  else $error("seg_fsm: shortening outside an early edge beyond SJWP");

  a_tx_point_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_point_r |=> !tx_point_r)
  else $error("seg_fsm: transmit point wider than one clock");

  a_sample_point_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_point_r |=> !sample_point_r)
  else $error("seg_fsm: sample point wider than one clock");

  a_tx_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    bit_start |-> !awaiting_sample_r)
  else $error("seg_fsm: two transmit points without a sample point");

  a_sample_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    sample_now |-> awaiting_sample_r)
  else $error("seg_fsm: two sample points without a transmit point");

  a_restart_no_tx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_RESTART) && (position_r != POS_ZERO) |=> !tx_point_r)
  else $error("seg_fsm: transmit point from a restart");

  a_new_bit_tx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_action == ACT_NEW_BIT) |=> tx_point_r)
  else $error("seg_fsm: new bit without a transmit point");

  a_sample_on_quantum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    sample_now |-> (quantum_count_r == COUNT_ZERO))
  else $error("seg_fsm: sample clock off a quantum boundary");

  a_sample_in_phase1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    sample_now |-> (segment_r == SEG_PHASE1))
  else $error("seg_fsm: sample clock outside PHASE_SEG1");

  a_bit_start_on_quantum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (position_r == POS_ZERO) |-> (quantum_count_r == COUNT_ZERO) && (segment_r == SEG_SYNC))
  else $error("seg_fsm: position 0 off a quantum boundary or outside SYNC_SEG");

  a_count_in_sync_seg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (segment_r == SEG_SYNC) |-> (POS_W'(quantum_count_r) == position_r))
  else $error("seg_fsm: prescaler count and position disagree in SYNC_SEG");

  a_count_below_prescaler :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    quantum_count_r < i_derived.prescaler)
  else $error("seg_fsm: prescaler count out of range");

  a_segment_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    1'b1 |=> (segment_r == SEG_SYNC) || (segment_r >= $past(
      segment_r
  )) || ((segment_r == SEG_PROP) && $past(
      realign
  )))
  else $error("seg_fsm: segment moved backward");

  a_sampled_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_now |=> sample_point_r && (sampled_bit_r == $past(
      sample_value
  )))
  else $error("seg_fsm: sampled bit is not the sample value of the sample clock");

  a_sampled_level_sam_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_now && !i_sam |=> (sampled_bit_r == $past(
      i_rx_level
  )))
  else $error("seg_fsm: without triple sampling the sampled bit is not the level");

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // Triple sampling
  a_sam_off_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sam |-> (sample_value == i_rx_level))
  else $error("seg_fsm: sample value differs from the level with triple sampling off");

  a_sam_majority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_now && i_sam && first_taken_r && second_taken_r |-> (sample_value == (
      (first_sample_r == second_sample_r) ? first_sample_r : i_rx_level)))
  else $error("seg_fsm: sample value is not the majority of three");

  a_sam_missing_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(first_taken_r && second_taken_r) |-> (sample_value == i_rx_level))
  else $error("seg_fsm: sample value with a missing sample is not the level");

  a_sam_marks_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action != ACT_NONE) || sample_now |=> !first_taken_r && !second_taken_r)
  else $error("seg_fsm: triple-sampling mark kept over a synchronization or a sample clock");

  a_sam_first_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_NONE) && !sample_now && (position_r == i_derived.sam_first_pos)
    |=> first_taken_r && (first_sample_r == $past(i_rx_level)))
  else $error("seg_fsm: first sample not taken at its position");

  a_sam_second_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_action == ACT_NONE) && !sample_now && (position_r == i_derived.sam_second_pos)
    |=> second_taken_r && (second_sample_r == $past(i_rx_level)))
  else $error("seg_fsm: second sample not taken at its position");

  a_sam_first_only_at_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_action == ACT_NONE) && (position_r == i_derived.sam_first_pos))
    |=> $stable(first_sample_r) && (!first_taken_r || $past(first_taken_r)))
  else $error("seg_fsm: first sample taken away from its position");

  a_sam_second_only_at_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_action == ACT_NONE) && (position_r == i_derived.sam_second_pos))
    |=> $stable(second_sample_r) && (!second_taken_r || $past(second_taken_r)))
  else $error("seg_fsm: second sample taken away from its position");

  // The three samples lie one quantum apart inside PROP_SEG and PHASE_SEG1
  a_sam_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (int'(i_derived.sam_first_pos) >= int'(i_derived.prescaler))
      && (int'(i_derived.sam_second_pos)
          == int'(i_derived.sam_first_pos) + int'(i_derived.prescaler))
      && (int'(i_derived.sp_pos) == int'(i_derived.sam_second_pos) + int'(i_derived.prescaler)))
  else $error("seg_fsm: triple-sampling positions not at SP - 2P and SP - P");

  // After the sample clock no earlier sample is held for the next bit
  a_sam_marks_clear_after_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_config_fault)
    (segment_r == SEG_PHASE2) |-> !first_taken_r && !second_taken_r)
  else $error("seg_fsm: triple-sampling mark held after the sample point");

  a_sampled_bit_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sample_now |=> $stable(sampled_bit_r))
  else $error("seg_fsm: sampled bit changed outside a sample point");

  // verilog_format: on
`endif

endmodule
