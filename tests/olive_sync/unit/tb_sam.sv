// Unit test of triple sampling through the receive path: rx_filter, resync and seg_fsm wired as
// in the top level. A pulse that passes the filter and covers one of the three samples leaves the
// sampled bit alone, one covering two changes it; with triple sampling off the sample clock alone
// decides. The timing model runs alongside on the filtered level and checks every clock.
module tb_sam;
  import olive_sync_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CLOCKS = 20000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int RESET_CLOCKS = 2;
  localparam int START_CLOCKS = 20;
  localparam int TAIL_BITS = 2;
  localparam int SAMPLE_COUNT = 3;
  localparam int RESET_CASES = 40;
  // Pulse starts swept from three quanta before the first sample to one clock after the last
  localparam int START_MARGIN_QUANTA = 3;

  // Pulse polarity against the bit it disturbs
  localparam int DOMINANT_IN_RECESSIVE = 0;
  localparam int RECESSIVE_IN_DOMINANT = 1;

  // Which samples a pulse covers, as a count per kind
  typedef enum int {
    COVER_NONE,
    COVER_FIRST,
    COVER_SECOND,
    COVER_THIRD,
    COVER_TWO,
    COVER_THREE,
    COVER_FILTERED
  } cover_e;
  localparam int COVER_COUNT = 7;

  logic clk;
  logic rst_n;
  logic pin;
  logic hs_enable;
  logic sam;
  timing_derived_t derived;

  logic rx_level;
  logic rx_fall;
  logic rx_pending;
  sync_action_e action;
  logic [POS_W-1:0] position;
  segment_e segment;
  logic sample_now;
  logic sample_value;
  logic bit_end;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic hard_sync;
  logic resync;
  logic limited;
  logic phase_valid;
  logic [PHASE_W-1:0] phase_error;

  // Model outputs; the ones this bench does not compare are left open
  logic exp_sample_point;
  logic exp_sampled_bit;
  logic exp_sample_now;
  logic exp_sample_value;
  sync_action_e exp_action;

  int unsigned cases = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned clock_count = 0;
  int unsigned tick_count = 0;
  int unsigned cover_cases[2][COVER_COUNT] = '{default: '{default: 0}};
  int unsigned missing_cases = 0;
  bit model_valid = 1'b0;
  int seed;
  string scenario;

  olive_sync_rx_filter u_filter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_sync     (pin),
      .i_tx_level    (RECESSIVE),
      .i_loopback    (1'b0),
      .i_prescaler   (derived.prescaler),
      .i_config_fault(1'b0),
      .o_rx_level    (rx_level),
      .o_rx_fall     (rx_fall),
      .o_pending     (rx_pending)
  );

  olive_sync_resync u_resync (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_fall     (rx_fall),
      .i_position    (position),
      .i_segment     (segment),
      .i_prev_sample (sampled_bit),
      .i_sample_now  (sample_now),
      .i_hs_enable   (hs_enable),
      .i_tx_dominant (1'b0),
      .i_derived     (derived),
      .i_config_fault(1'b0),
      .o_action      (action),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_limited     (limited),
      .o_phase_valid (phase_valid),
      .o_phase_error (phase_error)
  );

  olive_sync_seg_fsm u_seg_fsm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_derived     (derived),
      .i_action      (action),
      .i_rx_level    (rx_level),
      .i_sam         (sam),
      .i_config_fault(1'b0),
      .o_position    (position),
      .o_segment     (segment),
      .o_sample_now  (sample_now),
      .o_sample_value(sample_value),
      .o_bit_end     (bit_end),
      .o_tx_point    (tx_point),
      .o_sample_point(sample_point),
      .o_sampled_bit (sampled_bit)
  );

  olive_sync_timing_model u_model (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_derived         (derived),
      .i_rx_level        (rx_level),
      .i_rx_fall         (rx_fall),
      .i_hs_enable       (hs_enable),
      .i_tx_dominant     (1'b0),
      .i_sam             (sam),
      .o_action          (exp_action),
      .o_position        (),
      .o_segment         (),
      .o_sample_now      (exp_sample_now),
      .o_sample_value    (exp_sample_value),
      .o_bit_end         (),
      .o_tx_point        (),
      .o_sample_point    (exp_sample_point),
      .o_sampled_bit     (exp_sampled_bit),
      .o_hard_sync       (),
      .o_resync          (),
      .o_limited         (),
      .o_phase_valid     (),
      .o_phase_error     (),
      .o_position_nxt    (),
      .o_eligible        (),
      .o_edge_error      (),
      .o_synced          (),
      .o_first_taken     (),
      .o_second_taken    (),
      .o_majority_used   (),
      .o_majority_differs()
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // A hang is a failure
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR tb_sam watchdog: %0d clocks without finishing", clock_count);
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR tb_sam clock %0d: %s | %s", tick_count, what, scenario);
    end
  endfunction

  function automatic string cover_name(int index);
    case (index)
      COVER_NONE: return "no sample";
      COVER_FIRST: return "first sample only";
      COVER_SECOND: return "second sample only";
      COVER_THIRD: return "sample clock only";
      COVER_TWO: return "two samples";
      COVER_THREE: return "all three samples";
      default: return "pulse removed by the filter";
    endcase
  endfunction

  // One clock. The model's combinational outputs are compared in the middle of the clock, its
  // flops after the clock edge that the bench has just passed.
  task automatic tick();
    @(posedge clk);
    #1;
    if (model_valid && rst_n && (exp_sample_now !== sample_now)) begin
      report_error($sformatf("o_sample_now %b, model %b", sample_now, exp_sample_now));
    end
    if (model_valid && rst_n && exp_sample_now && (exp_sample_value !== sample_value)) begin
      report_error($sformatf("o_sample_value %b, model %b", sample_value, exp_sample_value));
    end
    if (model_valid && rst_n && (exp_action !== action)) begin
      report_error($sformatf("o_action %0d, model %0d", action, exp_action));
    end
    @(negedge clk);
    tick_count++;
    if (!rst_n) model_valid = 1'b1;
    if (model_valid) begin
      checks++;
      if (exp_sample_point !== sample_point) begin
        report_error($sformatf("o_sample_point %b, model %b", sample_point, exp_sample_point));
      end
      if (exp_sampled_bit !== sampled_bit) begin
        report_error($sformatf("o_sampled_bit %b, model %b", sampled_bit, exp_sampled_bit));
      end
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Reset with a new timing set and triple-sampling switch, as a commit would load them
  task automatic apply_reset(timing_derived_t next_derived, logic next_sam);
    rst_n = 1'b0;
    pin = RECESSIVE;
    derived = next_derived;
    sam = next_sam;
    ticks(RESET_CLOCKS);
    rst_n = 1'b1;
  endtask

  // One scenario: a hard sync on a falling edge starts bit 0, then bit 1 carries a pulse of the
  // other level over positions first .. first + length - 1 of bit 1 (positions counted from the
  // edge clock, after the filter). Bit 0 is dominant, so no edge of the pulse is eligible and the
  // bit keeps its timing. Returns the sampled bit of bit 1 and checks both sample clocks.
  task automatic run_pulse(int polarity, int first, int length, output logic bit1_value);
    int   p_value;
    int   bit_len;
    int   sp_pos;
    int   total;
    int   edge_clock;
    int   sample_clocks[$];
    logic bit1_level;
    p_value = int'(derived.prescaler);
    bit_len = int'(derived.bit_last) + 1;
    sp_pos = int'(derived.sp_pos);
    bit1_level = (polarity == DOMINANT_IN_RECESSIVE) ? RECESSIVE : DOMINANT;
    total = (2 + TAIL_BITS) * bit_len;
    bit1_value = 1'bx;
    hs_enable = 1'b1;
    pin = RECESSIVE;
    ticks(p_value + 2);
    // The pin shows the level of position r in clock r - (P + 1) before the edge clock: the
    // filter delays every run of at least P + 1 samples by exactly P + 1 clocks
    // (inputs set after a falling edge belong to the clock that the next rising edge ends)
    edge_clock = tick_count + p_value + 1;
    for (int r = 0; r < total + p_value + 2; r++) begin
      logic level;
      if (r < bit_len) level = DOMINANT;
      else if (r < 2 * bit_len) level = bit1_level;
      else level = (polarity == DOMINANT_IN_RECESSIVE) ? RECESSIVE : DOMINANT;
      if ((r >= 2 * bit_len + bit_len / 2) || (r >= total)) level = RECESSIVE;
      if ((r >= bit_len + first) && (r < bit_len + first + length)) level = ~bit1_level;
      pin = level;
      tick();
      // Synchronization is only the hard sync of the edge clock
      if (int'(tick_count) == edge_clock + 1) hs_enable = 1'b0;
      if (sample_point && (int'(tick_count) > edge_clock)) begin
        sample_clocks.push_back(int'(tick_count) - 1 - edge_clock);
        if (int'(tick_count) - 1 - edge_clock == bit_len + sp_pos) bit1_value = sampled_bit;
      end
    end
    pin = RECESSIVE;
    ticks(p_value + 2);
    // The sample clocks do not move: SP after the edge clock, then N later
    if ((sample_clocks.size() < 2) || (sample_clocks[0] != sp_pos) ||
        (sample_clocks[1] != bit_len + sp_pos)) begin
      report_error($sformatf(
                   "sample clocks at %p after the edge clock, expected %0d and %0d first",
                   sample_clocks,
                   sp_pos,
                   bit_len + sp_pos
                   ));
    end
  endtask

  task automatic pulse_case(timing_t timing, logic sam_on, int polarity, int first, int length);
    timing_derived_t next_derived;
    int p_value;
    int sample_positions[SAMPLE_COUNT];
    int covered;
    int kind;
    bit changes;
    logic bit1_level;
    logic got;
    logic expected;
    next_derived = timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
    p_value = int'(timing.prescaler);
    sample_positions = '{
        int'(next_derived.sam_first_pos),
        int'(next_derived.sam_second_pos),
        int'(next_derived.sp_pos)
    };
    covered = 0;
    kind = COVER_NONE;
    foreach (sample_positions[i]) begin
      if ((sample_positions[i] >= first) && (sample_positions[i] < first + length)) begin
        covered++;
        kind = COVER_FIRST + i;
      end
    end
    if (covered == 2) kind = COVER_TWO;
    if (covered == 3) kind = COVER_THREE;
    // A pulse of at most P samples never reaches the filtered level
    if (length <= p_value) kind = COVER_FILTERED;
    if (kind == COVER_FILTERED) changes = 1'b0;
    else if (sam_on) changes = (covered >= 2);
    else changes = (sample_positions[2] >= first) && (sample_positions[2] < first + length);
    bit1_level = (polarity == DOMINANT_IN_RECESSIVE) ? RECESSIVE : DOMINANT;
    expected = changes ? ~bit1_level : bit1_level;
    scenario = $sformatf(
        {
          "P%0d/%0d/%0d/%0d/%0d sam %b, %s pulse at positions %0d..%0d of bit 1 ",
          "(samples %0d %0d %0d)"
        },
        timing.prescaler,
        timing.prop_seg,
        timing.phase_seg1,
        timing.phase_seg2,
        timing.sjw,
        sam_on,
        (polarity == DOMINANT_IN_RECESSIVE) ? "dominant" : "recessive",
        first,
        first + length - 1,
        sample_positions[0],
        sample_positions[1],
        sample_positions[2]
    );
    apply_reset(next_derived, sam_on);
    run_pulse(polarity, first, length, got);
    if (got !== expected) begin
      report_error($sformatf(
                   "sampled bit of bit 1 is %b, expected %b (%s)", got, expected, cover_name(kind)
                   ));
    end
    cover_cases[sam_on][kind]++;
    cases++;
  endtask

  // Every pulse start from before the first sample to after the sample clock, with lengths from
  // one clock under the filter threshold to over two quanta, both polarities, SAM off and on
  task automatic sweep_set(timing_t timing);
    timing_derived_t next_derived;
    int p_value;
    int lengths[$];
    int first_low;
    int first_high;
    next_derived = timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
    p_value = int'(timing.prescaler);
    lengths = '{p_value, p_value + 1, p_value + 2, 2 * p_value, 2 * p_value + 1, 3 * p_value + 1};
    first_high = int'(next_derived.sp_pos) + 1;
    for (int sam_index = 0; sam_index < 2; sam_index++) begin
      for (int polarity = 0; polarity < 2; polarity++) begin
        first_low = int'(next_derived.sam_first_pos) - START_MARGIN_QUANTA * p_value;
        if (first_low < 0) first_low = 0;
        // A dominant pulse needs a recessive run of P + 1 samples before it to pass the filter
        if ((polarity == DOMINANT_IN_RECESSIVE) && (first_low < p_value + 1)) begin
          first_low = p_value + 1;
        end
        foreach (lengths[j]) begin
          for (int first = first_low; first <= first_high; first++) begin
            pulse_case(timing, 1'(sam_index), polarity, first, lengths[j]);
          end
        end
      end
    end
  endtask

  // The missing-sample rule. Bit 2 follows a recessive bit: the bus is dominant from its position
  // 0 (e = 0, no synchronization) over the first sample, recessive from recessive_from, dominant
  // again from edge_pos (an eligible late edge, lengthened by SJWP) over the new second sample,
  // and recessive from dominant_to through the new sample clock. The lengthening steps the
  // position back beyond the first sample's position, so the first sample is missing and the
  // sample value is the sample-clock level alone: recessive. A stale first sample (dominant)
  // would make the majority dominant.
  task automatic missing_sample_case(timing_t timing, logic sam_on, int recessive_from,
                                     int edge_pos, int dominant_to);
    timing_derived_t next_derived;
    int p_value;
    int bit_len;
    int sp_pos;
    int sjw_limit;
    int edge_clock;
    int lengthened_sample;
    int total;
    bit seen;
    next_derived = timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
    p_value = int'(next_derived.prescaler);
    bit_len = int'(next_derived.bit_last) + 1;
    sp_pos = int'(next_derived.sp_pos);
    sjw_limit = int'(next_derived.sjw_clks);
    scenario = $sformatf(
        {
          "P%0d/%0d/%0d/%0d/%0d sam %b, missing first sample: bit 2 dominant 0..%0d, ",
          "edge at %0d, recessive from %0d"
        },
        timing.prescaler,
        timing.prop_seg,
        timing.phase_seg1,
        timing.phase_seg2,
        timing.sjw,
        sam_on,
        recessive_from - 1,
        edge_pos,
        dominant_to
    );
    apply_reset(next_derived, sam_on);
    hs_enable = 1'b1;
    pin = RECESSIVE;
    ticks(p_value + 2);
    edge_clock = tick_count + p_value + 1;
    // Sample clock of bit 2 in the lengthened timing, counted from the edge clock of bit 0
    lengthened_sample = 2 * bit_len + sp_pos + sjw_limit;
    total = 5 * bit_len;
    seen = 1'b0;
    for (int r = 0; r < total + p_value + 2; r++) begin
      logic level;
      int   in_bit2;
      in_bit2 = r - 2 * bit_len;
      level   = RECESSIVE;
      if (r < bit_len) level = DOMINANT;
      if ((in_bit2 >= 0) && (in_bit2 < recessive_from)) level = DOMINANT;
      if ((in_bit2 >= edge_pos) && (in_bit2 < dominant_to)) level = DOMINANT;
      pin = level;
      tick();
      if (int'(tick_count) == edge_clock + 1) hs_enable = 1'b0;
      if (sample_point && (int'(tick_count) - 1 - edge_clock > bit_len + sp_pos) &&
          (int'(tick_count) - 1 - edge_clock <= lengthened_sample) && !seen) begin
        seen = 1'b1;
        if (int'(tick_count) - 1 - edge_clock != lengthened_sample) begin
          report_error($sformatf(
                       "bit 2 sample clock at %0d after the edge clock, expected %0d",
                       int'(tick_count) - 1 - edge_clock,
                       lengthened_sample
                       ));
        end else if (sampled_bit !== RECESSIVE) begin
          report_error($sformatf("bit 2 sampled %b, expected the sample-clock level 1", sampled_bit
                       ));
        end
      end
    end
    if (!seen) report_error("no sample point of bit 2");
    pin = RECESSIVE;
    ticks(p_value + 2);
    missing_cases++;
    cases++;
  endtask

  task automatic missing_sample_set(timing_t timing);
    timing_derived_t next_derived;
    int p_value;
    int first_pos;
    int second_pos;
    int sp_pos;
    int sjw_limit;
    next_derived = timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
    p_value = int'(next_derived.prescaler);
    first_pos = int'(next_derived.sam_first_pos);
    second_pos = int'(next_derived.sam_second_pos);
    sp_pos = int'(next_derived.sp_pos);
    sjw_limit = int'(next_derived.sjw_clks);
    // First missing, second retaken: SP - 2P + SJWP - 1 < edge <= SP - P + SJWP - 1, edge <= SP
    for (
        int edge_pos = first_pos + sjw_limit; edge_pos <= second_pos + sjw_limit - 1; edge_pos++
    ) begin
      int dominant_to;
      if ((edge_pos > sp_pos) || (edge_pos <= sjw_limit)) continue;
      // Runs of at least P + 1 samples on both sides of every change, so the filter passes them
      dominant_to = second_pos + sjw_limit + 1;
      if (dominant_to < edge_pos + p_value + 1) dominant_to = edge_pos + p_value + 1;
      if (dominant_to > sp_pos + sjw_limit) continue;
      for (
          int recessive_from = first_pos + 1;
          recessive_from <= edge_pos - p_value - 1;
          recessive_from++
      ) begin
        if (recessive_from < p_value + 1) continue;
        missing_sample_case(timing, 1'b1, recessive_from, edge_pos, dominant_to);
        missing_sample_case(timing, 1'b0, recessive_from, edge_pos, dominant_to);
      end
    end
  endtask

  // Reset at a random clock of a random scenario, then a clean scenario: the marks and the
  // sampled bit start over
  task automatic reset_case(timing_t timing);
    timing_derived_t next_derived;
    logic got;
    int p_value;
    int run_clocks;
    next_derived = timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
    p_value = int'(timing.prescaler);
    scenario = "reset in operation";
    apply_reset(next_derived, 1'($urandom_range(1)));
    hs_enable  = 1'($urandom_range(1));
    run_clocks = $urandom_range(4 * (int'(next_derived.bit_last) + 1), 1);
    for (int clock = 0; clock < run_clocks; clock++) begin
      if ($urandom_range(3) == 0) pin = ~pin;
      if ($urandom_range(7) == 0) hs_enable = ~hs_enable;
      tick();
    end
    cases++;
    // A covered first sample in the clean scenario that follows must not meet a stale mark
    pulse_case(timing, 1'b1, RECESSIVE_IN_DOMINANT, int'(next_derived.sam_first_pos) - 1,
               p_value + 1);
  endtask

  initial begin
    timing_t sets[$];
    // Reset from time 0: the flops start random and the model is defined only from a reset
    rst_n = 1'b0;
    pin = RECESSIVE;
    hs_enable = 1'b0;
    sam = 1'b0;
    derived = timing_derive_const(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1,
                                  DEFAULT_PHASE_SEG2, DEFAULT_SJW);
    scenario = "start";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sam: seed %0d", seed);

    // Random initial state: random inputs in the first reset
    for (int clock = 0; clock < START_CLOCKS; clock++) begin
      pin = 1'($urandom_range(1));
      hs_enable = 1'($urandom_range(1));
      sam = 1'($urandom_range(1));
      tick();
    end

    sets = '{
        timing_from_ints(1, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 1),
        timing_from_ints(1, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 2),
        timing_from_ints(1, 3, 2, 2, 2),
        timing_from_ints(2, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 1),
        timing_from_ints(2, 2, 3, 4, 2),
        timing_from_ints(3, 2, 2, 3, 1),
        timing_from_ints
        (
            DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW
        ),
        timing_from_ints(DEFAULT_PRESCALER, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 2)
    };
    foreach (sets[i]) sweep_set(sets[i]);
    foreach (sets[i]) missing_sample_set(sets[i]);
    for (int i = 0; i < RESET_CASES; i++) reset_case(sets[$urandom_range(sets.size()-1)]);

    for (int sam_index = 0; sam_index < 2; sam_index++) begin
      for (int kind = 0; kind < COVER_COUNT; kind++) begin
        $display("tb_sam: triple sampling %s, pulse over %-28s cases %0d",
                 (sam_index != 0) ? "on " : "off", cover_name(kind), cover_cases[sam_index][kind]);
        if (cover_cases[sam_index][kind] == 0) begin
          report_error($sformatf("no case of a pulse over %s", cover_name(kind)));
        end
      end
    end
    $display("tb_sam: %0d missing-sample cases", missing_cases);
    if (missing_cases == 0) report_error("no missing-sample case");
    $display("tb_sam: %0d clocks compared with the model", checks);
    $display("RESULT tb_sam cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_sam: %0d errors", errors);
  end

  // The sampled bit changes only with a sample point
  logic sampled_before;
  logic rst_n_before;
  always @(posedge clk) begin
    sampled_before <= sampled_bit;
    rst_n_before   <= rst_n;
  end

  a_sampled_with_point :
  assert property (@(posedge clk) disable iff (!model_valid)
                   (sampled_bit != sampled_before) && rst_n_before |-> sample_point)
  else report_error("assertion: o_sampled_bit changed without o_sample_point");

endmodule
