// Unit test of the olive_sync bit-timing core: seg_fsm and resync wired as in the top level,
// driven as the filter, bus monitor, transmitter and cfg would drive them, and compared every
// clock with a reference model; also checks the relative timing rules and strobe alternation.
// The directed groups run with triple sampling off and on, the random runs with either.
module tb_timing;
  import olive_sync_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam longint WATCHDOG_CLOCKS = 64'd60_000_000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int START_RESET_CLOCKS = 3;
  localparam int CASE_RESET_CLOCKS = 2;
  localparam int WIDE_SAMPLE_POSITIONS = 6;
  localparam int LONG_BIT_CLOCKS = 8000;
  localparam int WIDE_PRESCALER = 255;
  localparam int RANDOM_SETS_SJW = 8;
  localparam int RANDOM_RUNS = 24;
  localparam int RANDOM_RUN_CLOCKS = 60000;
  localparam int STROBE_RUNS = 4;
  localparam int STROBE_RUN_CLOCKS = 100000;
  localparam int RESET_CASES = 60;
  localparam int RESET_ONE_IN = 6000;
  localparam int TIMING_CHANGE_ONE_IN = 3000;
  localparam int MAX_RESET_HOLD = 3;
  localparam int NO_CLOCK = -1;
  // Random timing sets: prescaler ranges, and short segments when the prescaler is large
  localparam int SMALL_PRESCALER_MAX = 12;
  localparam int MEDIUM_PRESCALER_MAX = 40;
  localparam int LARGE_P_PROP_SEG_MAX = 8;
  localparam int LARGE_P_PHASE_SEG_MAX = 4;
  // Random bus: whole bits of a remote node, and the longest wait for a chosen position
  localparam int REMOTE_BITS_MAX = 5;
  localparam int TARGET_WAIT_BITS = 4;
  // Toggle odds of hostile mode, and of the bus monitor level at a sample point
  localparam int HOSTILE_HS_ONE_IN = 16;
  localparam int HOSTILE_TX_ONE_IN = 8;
  localparam int MONITOR_HS_ONE_IN = 4;
  // Reset cases: run length before and after the reset
  localparam int RESET_LEAD_CLOCKS_MAX = 3000;
  localparam int RESET_TAIL_CLOCKS_MIN = 500;
  localparam int RESET_TAIL_CLOCKS_MAX = 4000;
  // Loop guards, in bits
  localparam int WALK_GUARD_BITS = 3;
  localparam int TAIL_GUARD_BITS = 4;
  localparam int GUARD_SLACK_CLOCKS = 10;

  // Test groups: every edge is counted in the group that drove it
  typedef enum int {
    GRP_SWEEP,
    GRP_SJW_LIMIT,
    GRP_SAMPLE_CLOCK,
    GRP_SECOND_EDGE,
    GRP_PREV_DOMINANT,
    GRP_TX_RULE,
    GRP_STROBE_ORDER,
    GRP_RANDOM,
    GRP_RESET
  } group_e;
  localparam int GROUP_COUNT = 9;

  // Edge classes, counted over all groups (one edge may fall in several)
  typedef enum int {
    CLS_IGNORED_SYNCED,
    CLS_IGNORED_PREV_DOMINANT,
    CLS_HARD_SYNC_POS0,
    CLS_HARD_SYNC_BEFORE_SP,
    CLS_HARD_SYNC_AFTER_SP,
    CLS_HARD_SYNC_TX_DOMINANT,
    CLS_LATE_ZERO,
    CLS_LATE_SYNC_SEG,
    CLS_LATE_FULL,
    CLS_LATE_LIMITED,
    CLS_LATE_TX_IGNORED,
    CLS_SAMPLE_CLOCK,
    CLS_EARLY_PHASE2,
    CLS_EARLY_FULL,
    CLS_EARLY_LIMITED,
    CLS_EARLY_TX_DOMINANT,
    CLS_SJW_EQUALS_PHASE2
  } class_e;
  localparam int CLASS_COUNT = 17;

  // Sample clocks with triple sampling on, by what the sample value was made of
  typedef enum int {
    SAM_MAJORITY,
    SAM_MAJORITY_DIFFERS,
    SAM_FIRST_MISSING,
    SAM_BOTH_MISSING
  } sam_class_e;
  localparam int SAM_CLASS_COUNT = 4;

  // Triple-sampling setting of the timing sets requested: off, on, or drawn per set
  localparam int SAM_SET_OFF = 0;
  localparam int SAM_SET_ON = 1;
  localparam int SAM_SET_RANDOM = 2;

  // Phase-error magnitudes around the SJW limit, per sign
  localparam int BOUNDARY_COUNT = 5;
  localparam int SIGN_LATE = 0;
  localparam int SIGN_EARLY = 1;

  localparam int STROBE_NONE = 0;
  localparam int STROBE_TX = 1;
  localparam int STROBE_SAMPLE = 2;

  // Stimulus and DUT nets
  logic clk = 1'b0;
  logic rst_n;
  logic rx_level = RECESSIVE;
  logic rx_fall = 1'b0;
  logic hs_enable = 1'b0;
  logic tx_dominant = 1'b0;
  logic sam = 1'b0;
  timing_derived_t derived = timing_derive_const(
      DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW
  );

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

  // Model outputs
  sync_action_e exp_action;
  logic [POS_W-1:0] exp_position;
  segment_e exp_segment;
  logic exp_sample_now;
  logic exp_sample_value;
  logic exp_first_taken;
  logic exp_second_taken;
  logic exp_majority_used;
  logic exp_majority_differs;
  logic exp_bit_end;
  logic exp_tx_point;
  logic exp_sample_point;
  logic exp_sampled_bit;
  logic exp_hard_sync;
  logic exp_resync;
  logic exp_limited;
  logic exp_phase_valid;
  logic [PHASE_W-1:0] exp_phase_error;
  logic exp_eligible;
  logic [PHASE_W-1:0] exp_edge_error;
  logic exp_synced;

  // Drive of the coming clock
  logic drv_rst_n;
  logic drv_level;
  logic drv_hs;
  logic drv_txdom;

  // Reset as driven, held low from time 0 until the bench has started
  logic rst_n_q = 1'b0;
  bit bench_started;
  bit state_valid = 1'b0;
  longint cycle = 0;
  logic [POS_W-1:0] exp_position_nxt;

  // Timing sets: the sequence writes a request, the commit process takes it at a bit end or reset
  timing_t active_timing = timing_from_ints(
      DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW
  );
  timing_t pending_timing;
  logic pending_sam;
  int sam_setting = SAM_SET_OFF;
  int unsigned timing_requests = 0;
  int unsigned timing_commits = 0;
  bit commit_now = 1'b0;

  // Results
  int unsigned errors = 0;
  int unsigned edges_checked = 0;
  int unsigned clocks_checked = 0;
  int unsigned relative_checks = 0;
  int unsigned directed_checks = 0;
  int unsigned alternations = 0;
  int unsigned resets_applied = 0;
  int unsigned timing_changes = 0;
  int unsigned group_edges[GROUP_COUNT] = '{default: 0};
  int unsigned class_edges[CLASS_COUNT] = '{default: 0};
  int unsigned sam_samples[SAM_CLASS_COUNT] = '{default: 0};
  int unsigned sam_value_checks = 0;
  int unsigned boundary_edges[2][BOUNDARY_COUNT] = '{default: '{default: 0}};
  group_e group;
  int seed;

  // Edge capture for directed expectations
  sync_action_e edge_action = ACT_NONE;
  int edge_position = 0;
  int unsigned edge_count = 0;

  // Relative timing expectations, in bench clocks
  longint expect_sample_cycle = NO_CLOCK;
  longint expect_tx_cycle = NO_CLOCK;
  longint expect_pos_one_cycle = NO_CLOCK;
  int last_strobe = STROBE_NONE;

  olive_sync_resync u_resync (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_fall     (rx_fall),
      .i_position    (position),
      .i_segment     (segment),
      .i_prev_sample (sampled_bit),
      .i_sample_now  (sample_now),
      .i_hs_enable   (hs_enable),
      .i_tx_dominant (tx_dominant),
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
      .i_tx_dominant     (tx_dominant),
      .i_sam             (sam),
      .o_action          (exp_action),
      .o_position        (exp_position),
      .o_segment         (exp_segment),
      .o_sample_now      (exp_sample_now),
      .o_sample_value    (exp_sample_value),
      .o_bit_end         (exp_bit_end),
      .o_tx_point        (exp_tx_point),
      .o_sample_point    (exp_sample_point),
      .o_sampled_bit     (exp_sampled_bit),
      .o_hard_sync       (exp_hard_sync),
      .o_resync          (exp_resync),
      .o_limited         (exp_limited),
      .o_phase_valid     (exp_phase_valid),
      .o_phase_error     (exp_phase_error),
      .o_position_nxt    (exp_position_nxt),
      .o_eligible        (exp_eligible),
      .o_edge_error      (exp_edge_error),
      .o_synced          (exp_synced),
      .o_first_taken     (exp_first_taken),
      .o_second_taken    (exp_second_taken),
      .o_majority_used   (exp_majority_used),
      .o_majority_differs(exp_majority_differs)
  );

  // ---------------------------------------------------------------------------------------------
  // Helpers

  function automatic int urand(input int max_value);
    return int'($urandom_range(32'(max_value), 0));
  endfunction

  function automatic int urand_between(input int low, input int high);
    return low + urand(high - low);
  endfunction

  function automatic timing_t make_timing(input int prescaler, input int prop_seg,
                                          input int phase_seg1, input int phase_seg2,
                                          input int sjw);
    return timing_from_ints(prescaler, prop_seg, phase_seg1, phase_seg2, sjw);
  endfunction

  function automatic timing_derived_t derive(input timing_t timing);
    return timing_derive_const(
        int'(timing.prescaler),
        int'(timing.prop_seg),
        int'(timing.phase_seg1),
        int'(timing.phase_seg2),
        int'(timing.sjw)
    );
  endfunction

  function automatic int quanta_clks(input timing_t timing);
    return int'(timing.prescaler);
  endfunction

  function automatic int sample_clk(input timing_t timing);
    return (1 + int'(timing.prop_seg) + int'(timing.phase_seg1)) * int'(timing.prescaler);
  endfunction

  function automatic int bit_clks(input timing_t timing);
    return (1 + int'(timing.prop_seg) + int'(timing.phase_seg1) + int'(timing.phase_seg2))
        * int'(timing.prescaler);
  endfunction

  function automatic int sjw_clks(input timing_t timing);
    return int'(timing.sjw) * int'(timing.prescaler);
  endfunction

  // The action table, for an eligible edge at position c of a bit that has had no edge yet
  function automatic sync_action_e table_action(input timing_t timing, input int edge_pos,
                                                input logic hs, input logic txdom);
    int phase_err;
    bit late;
    late = (edge_pos <= sample_clk(timing));
    phase_err = late ? edge_pos : edge_pos - bit_clks(timing);
    if (hs) return late ? ACT_RESTART : ACT_NEW_BIT;
    if (late) begin
      if ((phase_err == 0) || txdom) return ACT_NONE;
      return (phase_err <= sjw_clks(timing)) ? ACT_RESTART : ACT_LENGTHEN;
    end
    return (-phase_err <= sjw_clks(timing)) ? ACT_NEW_BIT : ACT_SHORTEN;
  endfunction

  function automatic timing_t random_timing();
    int prescaler;
    int prop_seg;
    int phase_seg1;
    int phase_seg2;
    int sjw;
    case (urand(
        15
    ))
      0: prescaler = 1;
      1: prescaler = 2;
      2: prescaler = 3;
      3, 4, 5: prescaler = DEFAULT_PRESCALER;
      6, 7, 8, 9: prescaler = urand_between(PRESCALER_MIN, SMALL_PRESCALER_MAX);
      10, 11, 12, 13: prescaler = urand_between(PRESCALER_MIN, MEDIUM_PRESCALER_MAX);
      default: prescaler = urand_between(PRESCALER_MIN, PRESCALER_MAX);
    endcase
    if (urand(3) == 0) begin
      prop_seg   = PROP_SEG_MIN;
      phase_seg1 = PHASE_SEG1_MIN;
      phase_seg2 = PHASE_SEG2_MIN;
    end else begin
      prop_seg   = urand_between(PROP_SEG_MIN, PROP_SEG_MAX);
      phase_seg1 = urand_between(PHASE_SEG1_MIN, PHASE_SEG1_MAX);
      phase_seg2 = urand_between(PHASE_SEG2_MIN, PHASE_SEG2_MAX);
    end
    // Large prescalers with long bits take most of the run time: keep them shorter
    if (prescaler > MEDIUM_PRESCALER_MAX) begin
      prop_seg   = urand_between(PROP_SEG_MIN, LARGE_P_PROP_SEG_MAX);
      phase_seg1 = urand_between(PHASE_SEG1_MIN, LARGE_P_PHASE_SEG_MAX);
      phase_seg2 = urand_between(PHASE_SEG2_MIN, LARGE_P_PHASE_SEG_MAX);
    end
    case (urand(
        3
    ))
      0: sjw = SJW_MIN;
      1: sjw = phase_seg2;
      default: sjw = urand_between(SJW_MIN, phase_seg2);
    endcase
    return make_timing(prescaler, prop_seg, phase_seg1, phase_seg2, sjw);
  endfunction

  function automatic string segment_name(input segment_e seg);
    case (seg)
      SEG_SYNC: return "SYNC";
      SEG_PROP: return "PROP";
      SEG_PHASE1: return "PHASE1";
      default: return "PHASE2";
    endcase
  endfunction

  function automatic string action_name(input sync_action_e act);
    case (act)
      ACT_NONE: return "NONE";
      ACT_RESTART: return "RESTART";
      ACT_NEW_BIT: return "NEW_BIT";
      ACT_LENGTHEN: return "LENGTHEN";
      ACT_SHORTEN: return "SHORTEN";
      default: return "ILLEGAL";
    endcase
  endfunction

  function automatic string sam_class_name(input int index);
    case (index)
      SAM_MAJORITY: return "majority of three samples";
      SAM_MAJORITY_DIFFERS: return "majority differs from the sample-clock level";
      SAM_FIRST_MISSING: return "first sample missing after a lengthening";
      default: return "both earlier samples missing after a lengthening";
    endcase
  endfunction

  function automatic string group_name(input int index);
    case (index)
      GRP_SWEEP: return "sweep (edge at every position)";
      GRP_SJW_LIMIT: return "SJW limit (SJWP-1, SJWP, SJWP+1, +-1 quantum)";
      GRP_SAMPLE_CLOCK: return "edge in the sample clock";
      GRP_SECOND_EDGE: return "second edge in one sample interval";
      GRP_PREV_DOMINANT: return "previous sample dominant";
      GRP_TX_RULE: return "transmitter rule";
      GRP_STROBE_ORDER: return "strobe ordering runs";
      GRP_RANDOM: return "random runs";
      default: return "reset in operation";
    endcase
  endfunction

  function automatic string class_name(input int index);
    case (index)
      CLS_IGNORED_SYNCED: return "ignored: synchronized since the last sample";
      CLS_IGNORED_PREV_DOMINANT: return "ignored: previous sample dominant";
      CLS_HARD_SYNC_POS0: return "hard sync at position 0";
      CLS_HARD_SYNC_BEFORE_SP: return "hard sync before the sample point";
      CLS_HARD_SYNC_AFTER_SP: return "hard sync after the sample point";
      CLS_HARD_SYNC_TX_DOMINANT: return "hard sync while transmitting dominant";
      CLS_LATE_ZERO: return "late edge, e = 0";
      CLS_LATE_SYNC_SEG: return "late edge inside SYNC_SEG (1 .. P-1)";
      CLS_LATE_FULL: return "late edge, full correction";
      CLS_LATE_LIMITED: return "late edge, limited (lengthen)";
      CLS_LATE_TX_IGNORED: return "late edge ignored, transmitting dominant";
      CLS_SAMPLE_CLOCK: return "edge in the sample clock";
      CLS_EARLY_PHASE2: return "edge inside PHASE_SEG2";
      CLS_EARLY_FULL: return "early edge, full correction";
      CLS_EARLY_LIMITED: return "early edge, limited (shorten)";
      CLS_EARLY_TX_DOMINANT: return "early edge while transmitting dominant";
      default: return "eligible edge with SJW = PHASE_SEG2";
    endcase
  endfunction

  function automatic void report_error(input string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      // A concatenated format must go through $sformatf: $display takes only a literal
      $display("%s",
               $sformatf(
                   {"ERROR tb_timing clock %0d: %s | pos %0d seg %s rx_fall %b rx_level %b hs %b ",
                    "txdom %b prev_sample %b timing P%0d/%0d/%0d/%0d/%0d sam %b group %s"}, cycle,
                     what, exp_position, segment_name(exp_segment), rx_fall, rx_level, hs_enable,
                     tx_dominant, exp_sampled_bit, active_timing.prescaler, active_timing.prop_seg,
                     active_timing.phase_seg1, active_timing.phase_seg2, active_timing.sjw, sam,
                     group_name(group)));
    end
  endfunction

  function automatic void compare_fail(input string name, input int expected, input int got);
    report_error($sformatf("%s expected %0d got %0d", name, expected, got));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-clock checks

  function automatic void classify_edge();
    int phase_err;
    int quantum;
    int sjw_limit;
    int magnitude;
    int sign_index;
    int deltas[BOUNDARY_COUNT];
    quantum   = int'(derived.prescaler);
    sjw_limit = int'(derived.sjw_clks);
    phase_err = int'($signed(exp_edge_error));
    if (!exp_eligible) begin
      if (exp_synced) class_edges[CLS_IGNORED_SYNCED]++;
      if (exp_sampled_bit == DOMINANT) class_edges[CLS_IGNORED_PREV_DOMINANT]++;
      return;
    end
    if (active_timing.sjw == active_timing.phase_seg2) class_edges[CLS_SJW_EQUALS_PHASE2]++;
    if (hs_enable) begin
      if (exp_position == '0) class_edges[CLS_HARD_SYNC_POS0]++;
      else if (exp_segment != SEG_PHASE2) class_edges[CLS_HARD_SYNC_BEFORE_SP]++;
      else class_edges[CLS_HARD_SYNC_AFTER_SP]++;
      if (tx_dominant) class_edges[CLS_HARD_SYNC_TX_DOMINANT]++;
      return;
    end
    if (exp_position == derived.sp_pos) class_edges[CLS_SAMPLE_CLOCK]++;
    if (exp_segment != SEG_PHASE2) begin
      if (phase_err == 0) class_edges[CLS_LATE_ZERO]++;
      else if (tx_dominant) class_edges[CLS_LATE_TX_IGNORED]++;
      else begin
        if (phase_err < quantum) class_edges[CLS_LATE_SYNC_SEG]++;
        if (phase_err <= sjw_limit) class_edges[CLS_LATE_FULL]++;
        else class_edges[CLS_LATE_LIMITED]++;
      end
      sign_index = SIGN_LATE;
    end else begin
      class_edges[CLS_EARLY_PHASE2]++;
      if (tx_dominant) class_edges[CLS_EARLY_TX_DOMINANT]++;
      if (-phase_err <= sjw_limit) class_edges[CLS_EARLY_FULL]++;
      else class_edges[CLS_EARLY_LIMITED]++;
      sign_index = SIGN_EARLY;
    end
    deltas = '{-1, 0, 1, -quantum, quantum};
    magnitude = (phase_err < 0) ? -phase_err : phase_err;
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      if (magnitude == sjw_limit + deltas[i]) boundary_edges[sign_index][i]++;
    end
  endfunction

  // Relative timing from the spec's action table, on the DUT's own outputs: where the next
  // sample and transmit points must fall after each synchronization.
  function automatic void check_relative();
    int edge_pos;
    int sample_pos;
    int bit_len;
    int sjw_limit;
    edge_pos = int'(position);
    sample_pos = int'(derived.sp_pos);
    bit_len = int'(derived.bit_last) + 1;
    sjw_limit = int'(derived.sjw_clks);

    if (tx_point && sample_point) report_error("o_tx_point and o_sample_point in the same clock");
    if (tx_point) begin
      if (last_strobe == STROBE_TX) report_error("two transmit points without a sample point");
      last_strobe = STROBE_TX;
    end
    if (sample_point) begin
      if (last_strobe != STROBE_TX) begin
        report_error("sample point not preceded by a transmit point");
      end else begin
        alternations++;
      end
      last_strobe = STROBE_SAMPLE;
    end
    if (int'(position) > int'(derived.bit_last)) begin
      report_error($sformatf("o_position %0d beyond N-1 = %0d", position, derived.bit_last));
    end

    if (expect_sample_cycle != NO_CLOCK) begin
      if (sample_point && (cycle != expect_sample_cycle)) begin
        report_error(
            $sformatf(
            "o_sample_point at clock %0d, the correction puts it at %0d", cycle, expect_sample_cycle
            ));
        expect_sample_cycle = NO_CLOCK;
      end else if (cycle == expect_sample_cycle) begin
        if (!sample_point) report_error("no o_sample_point where the correction puts it");
        else relative_checks++;
        expect_sample_cycle = NO_CLOCK;
      end
    end
    if (expect_tx_cycle != NO_CLOCK) begin
      if (tx_point && (cycle != expect_tx_cycle)) begin
        report_error(
            $sformatf(
            "o_tx_point at clock %0d, the correction puts it at %0d", cycle, expect_tx_cycle));
        expect_tx_cycle = NO_CLOCK;
      end else if (cycle == expect_tx_cycle) begin
        if (!tx_point) report_error("no o_tx_point where the correction puts it");
        else relative_checks++;
        expect_tx_cycle = NO_CLOCK;
      end
    end
    if (expect_pos_one_cycle == cycle) begin
      if (position != POS_W'(1)) begin
        report_error($sformatf("o_position %0d after a restart, expected 1", position));
      end else begin
        relative_checks++;
      end
      expect_pos_one_cycle = NO_CLOCK;
    end

    if (rst_n) begin
      case (action)
        ACT_RESTART: begin
          expect_pos_one_cycle = cycle + 1;
          expect_sample_cycle  = cycle + sample_pos + 1;
        end
        ACT_NEW_BIT: begin
          expect_pos_one_cycle = cycle + 1;
          expect_tx_cycle = cycle + 1;
          expect_sample_cycle = cycle + sample_pos + 1;
        end
        ACT_LENGTHEN: expect_sample_cycle = cycle + sample_pos - edge_pos + sjw_limit + 1;
        ACT_SHORTEN: expect_tx_cycle = cycle + bit_len - edge_pos - sjw_limit + 1;
        default: ;
      endcase
    end else begin
      // The reset edge at the end of this clock starts over
      expect_sample_cycle = NO_CLOCK;
      expect_tx_cycle = NO_CLOCK;
      expect_pos_one_cycle = NO_CLOCK;
      last_strobe = STROBE_NONE;
    end
  endfunction

  function automatic void check_clock();
    if (!state_valid) return;
    clocks_checked++;
    // Flops: defined from the first reset edge on
    if (exp_position != position) compare_fail("o_position", exp_position, position);
    if (exp_segment != segment) compare_fail("o_segment", exp_segment, segment);
    if (exp_tx_point != tx_point) compare_fail("o_tx_point", exp_tx_point, tx_point);
    if (exp_sample_point != sample_point) begin
      compare_fail("o_sample_point", exp_sample_point, sample_point);
    end
    if (exp_sampled_bit != sampled_bit) begin
      compare_fail("o_sampled_bit", exp_sampled_bit, sampled_bit);
    end
    if (exp_hard_sync != hard_sync) compare_fail("o_hard_sync", exp_hard_sync, hard_sync);
    if (exp_resync != resync) compare_fail("o_resync", exp_resync, resync);
    if (exp_limited != limited) compare_fail("o_limited", exp_limited, limited);
    if (exp_phase_valid != phase_valid) begin
      compare_fail("o_phase_valid", exp_phase_valid, phase_valid);
    end
    // The phase error is defined with its valid strobe
    if (exp_phase_valid && (exp_phase_error != phase_error)) begin
      compare_fail("o_phase_error", int'($signed(exp_phase_error)), int'($signed(phase_error)));
    end
    // Combinational outputs describe an operating clock
    if (rst_n) begin
      if (exp_action != action) begin
        report_error($sformatf(
                     "o_action expected %s got %s", action_name(exp_action), action_name(action)));
      end
      if (exp_sample_now != sample_now) compare_fail("o_sample_now", exp_sample_now, sample_now);
      if (exp_bit_end != bit_end) compare_fail("o_bit_end", exp_bit_end, bit_end);
      // The sample value is defined in the sample clock
      if (exp_sample_now) begin
        sam_value_checks++;
        if (exp_sample_value != sample_value) begin
          compare_fail("o_sample_value", exp_sample_value, sample_value);
        end
        if (sam) begin
          if (exp_majority_used) sam_samples[SAM_MAJORITY]++;
          if (exp_majority_differs) sam_samples[SAM_MAJORITY_DIFFERS]++;
          if (!exp_first_taken && exp_second_taken) sam_samples[SAM_FIRST_MISSING]++;
          if (!exp_first_taken && !exp_second_taken) sam_samples[SAM_BOTH_MISSING]++;
        end
      end
      if (rx_fall) begin
        edges_checked++;
        group_edges[group]++;
        classify_edge();
        edge_action   = action;
        edge_position = int'(position);
        edge_count++;
      end
    end
    check_relative();
  endfunction

  // The units see the drive of a clock from its rising edge, as from the filter and monitor
  // flops; the filter leaves reset recessive.
  assign rst_n = bench_started && rst_n_q;

  always @(posedge clk) begin
    logic level_next;
    level_next = !rst_n ? RECESSIVE : drv_level;
    rx_fall <= (level_next == DOMINANT) && (rx_level == RECESSIVE);
    rx_level <= level_next;
    rst_n_q <= drv_rst_n;
    hs_enable <= drv_hs;
    tx_dominant <= drv_txdom;
    if (!rst_n) state_valid <= 1'b1;
    // cfg commits in a bit_end clock; reset loads a set as well
    if (commit_now) begin
      active_timing <= pending_timing;
      sam <= pending_sam;
      derived <= derive(pending_timing);
      timing_commits <= timing_requests;
      timing_changes <= timing_changes + 1;
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR tb_timing watchdog: %0d clocks without finishing", cycle);
    end
  end

  // Every clock is checked in its middle, when the combinational outputs have settled
  always @(negedge clk) begin
    check_clock();
    commit_now = (timing_requests != timing_commits) && (!rst_n || exp_bit_end);
  end

  // One clock: the rising edge applies the drive, the falling edge checks the clock
  task automatic tick();
    clk = 1'b1;
    #HALF_PERIOD;
    clk = 1'b0;
    #HALF_PERIOD;
  endtask

  task automatic request_timing(input timing_t timing);
    pending_timing = timing;
    case (sam_setting)
      SAM_SET_OFF: pending_sam = 1'b0;
      SAM_SET_ON: pending_sam = 1'b1;
      default: pending_sam = 1'(urand(1));
    endcase
    timing_requests++;
  endtask

  task automatic do_reset(input timing_t timing, input int clocks);
    request_timing(timing);
    drv_rst_n = 1'b0;
    drv_level = RECESSIVE;
    repeat (clocks) tick();
    drv_rst_n = 1'b1;
    resets_applied++;
  endtask

  // Run with the bus recessive until the next clock is the given position: in bit 0 when the
  // filter, which leaves reset recessive, could have passed an edge by then, else in bit 1
  task automatic walk_to_position(input int target);
    int bit_starts;
    int guard;
    bit_starts = (target > int'(derived.prescaler)) ? 1 : 0;
    guard = WALK_GUARD_BITS * (int'(derived.bit_last) + 1) + GUARD_SLACK_CLOCKS;
    drv_level = RECESSIVE;
    forever begin
      if (exp_position_nxt == '0) bit_starts++;
      if ((bit_starts >= 2) && (int'(exp_position_nxt) == target)) break;
      if (guard == 0) begin
        report_error($sformatf("bench: position %0d not reached", target));
        break;
      end
      guard--;
      tick();
    end
  endtask

  // Run on the current level until the model has given n more sample points and a transmit point
  task automatic run_tail(input int sample_points);
    int seen;
    int guard;
    seen  = 0;
    guard = TAIL_GUARD_BITS * (int'(derived.bit_last) + 1) * sample_points + GUARD_SLACK_CLOCKS;
    while ((seen < sample_points) && (guard > 0)) begin
      tick();
      if (exp_sample_point) seen++;
      guard--;
    end
    while (!exp_tx_point && (guard > 0)) begin
      tick();
      guard--;
    end
    tick();
  endtask

  // Drive one clock dominant and return the action the units took in it
  task automatic edge_clock(output bit seen, output sync_action_e taken);
    int unsigned count_before;
    count_before = edge_count;
    drv_level = DOMINANT;
    tick();
    seen  = (edge_count != count_before);
    taken = edge_action;
  endtask

  // Reset, then an eligible edge at position edge_pos of bit 0 or 1, dominant for dom_len clocks
  task automatic edge_case(input timing_t timing, input int edge_pos, input logic hs,
                           input logic txdom, input int dom_len, input bit check_table);
    sync_action_e expected;
    sync_action_e taken;
    bit seen;
    do_reset(timing, CASE_RESET_CLOCKS);
    drv_hs = hs;
    drv_txdom = txdom;
    walk_to_position(edge_pos);
    edge_clock(seen, taken);
    if (check_table) begin
      expected = table_action(timing, edge_pos, hs, txdom);
      directed_checks++;
      if (!seen || (taken != expected)) begin
        report_error($sformatf(
                     "edge at position %0d (hs %b txdom %b): action %s, table says %s",
                     edge_pos,
                     hs,
                     txdom,
                     action_name(
                         taken
                     ),
                     action_name(
                         expected
                     )
                     ));
      end
    end
    repeat (dom_len - 1) tick();
    drv_level = RECESSIVE;
    run_tail(1);
  endtask

  function automatic int dominant_length(input timing_t timing);
    return quanta_clks(timing) + 1 + urand(2 * quanta_clks(timing));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Groups

  task automatic sweep_set(input timing_t timing);
    int bit_len;
    int sample_pos;
    int sjw_limit;
    int quantum;
    int positions  [$];
    bit_len = bit_clks(timing);
    sample_pos = sample_clk(timing);
    sjw_limit = sjw_clks(timing);
    quantum = quanta_clks(timing);
    positions = {};
    if (quantum < WIDE_PRESCALER) begin
      for (int pos = 0; pos < bit_len; pos++) positions.push_back(pos);
    end else begin
      positions = '{
          0,
          1,
          quantum - 1,
          quantum,
          sjw_limit - 1,
          sjw_limit,
          sjw_limit + 1,
          sample_pos - 1,
          sample_pos,
          sample_pos + 1,
          bit_len - sjw_limit - 1,
          bit_len - sjw_limit,
          bit_len - sjw_limit + 1,
          bit_len - 1
      };
      for (int i = 0; i < WIDE_SAMPLE_POSITIONS; i++) positions.push_back(urand(bit_len - 1));
    end
    foreach (positions[i]) begin
      if ((positions[i] < 0) || (positions[i] >= bit_len)) continue;
      edge_case(timing, positions[i], 1'b0, 1'b0, dominant_length(timing), 1'b1);
      edge_case(timing, positions[i], 1'b1, 1'b0, dominant_length(timing), 1'b1);
    end
  endtask

  task automatic sjw_limit_set(input timing_t timing);
    int bit_len;
    int sample_pos;
    int sjw_limit;
    int quantum;
    int deltas[BOUNDARY_COUNT];
    int late_pos;
    int early_pos;
    bit_len = bit_clks(timing);
    sample_pos = sample_clk(timing);
    sjw_limit = sjw_clks(timing);
    quantum = quanta_clks(timing);
    deltas = '{-1, 0, 1, -quantum, quantum};
    for (int i = 0; i < BOUNDARY_COUNT; i++) begin
      late_pos = sjw_limit + deltas[i];
      if ((late_pos >= 1) && (late_pos <= sample_pos)) begin
        edge_case(timing, late_pos, 1'b0, 1'b0, dominant_length(timing), 1'b1);
      end
      early_pos = bit_len - (sjw_limit + deltas[i]);
      if ((early_pos > sample_pos) && (early_pos < bit_len)) begin
        edge_case(timing, early_pos, 1'b0, 1'b0, dominant_length(timing), 1'b1);
      end
    end
  endtask

  task automatic sample_clock_set(input timing_t timing);
    for (int mode = 0; mode < 4; mode++) begin
      if ((bit_clks(timing) > LONG_BIT_CLOCKS) && mode[1]) continue;
      edge_case(timing, sample_clk(timing), mode[0], mode[1], dominant_length(timing), 1'b1);
    end
  endtask

  task automatic tx_rule_set(input timing_t timing);
    int bit_len;
    int sample_pos;
    int sjw_limit;
    int quantum;
    int positions  [$];
    bit_len = bit_clks(timing);
    sample_pos = sample_clk(timing);
    sjw_limit = sjw_clks(timing);
    quantum = quanta_clks(timing);
    positions = '{
        1,
        quantum,
        sjw_limit,
        sjw_limit + 1,
        sample_pos,
        sample_pos + 1,
        bit_len - sjw_limit - 1,
        bit_len - 1
    };
    if (bit_len > LONG_BIT_CLOCKS) positions = '{sjw_limit, sample_pos + 1};
    foreach (positions[i]) begin
      if ((positions[i] < 0) || (positions[i] >= bit_len)) continue;
      // Late edges are ignored while the node drives dominant; early edges are taken
      edge_case(timing, positions[i], 1'b0, 1'b1, dominant_length(timing), 1'b1);
    end
    // A hard sync is never blocked by the transmitter rule
    edge_case(timing, quantum, 1'b1, 1'b1, dominant_length(timing), 1'b1);
    if (bit_len > LONG_BIT_CLOCKS) return;
    edge_case(timing, 0, 1'b1, 1'b1, dominant_length(timing), 1'b1);
    edge_case(timing, sample_pos + 1, 1'b1, 1'b1, dominant_length(timing), 1'b1);
  endtask

  // Clocks from an action at first_pos to the clock of the next sample
  function automatic int clocks_to_sample(input timing_t timing, input sync_action_e act,
                                          input int first_pos);
    case (act)
      ACT_RESTART, ACT_NEW_BIT: return sample_clk(timing);
      ACT_LENGTHEN: return sample_clk(timing) - first_pos + sjw_clks(timing);
      ACT_SHORTEN: return bit_clks(timing) - first_pos - sjw_clks(timing) + sample_clk(timing);
      default: return 0;
    endcase
  endfunction

  // A synchronization, then a second edge 2P + 2 clocks later
  task automatic second_edge_case(input timing_t timing, input int first_pos, input logic hs,
                                  input logic txdom);
    sync_action_e first_action;
    sync_action_e taken;
    bit seen;
    int quantum;
    int gap;
    quantum = quanta_clks(timing);
    gap = 2 * (quantum + 1);
    first_action = table_action(timing, first_pos, hs, txdom);
    do_reset(timing, CASE_RESET_CLOCKS);
    drv_hs = hs;
    drv_txdom = txdom;
    walk_to_position(first_pos);
    drv_level = DOMINANT;
    repeat (quantum + 1) tick();
    drv_level = RECESSIVE;
    repeat (quantum + 1) tick();
    drv_txdom = 1'b0;
    edge_clock(seen, taken);
    if ((first_action != ACT_NONE) && (gap <= clocks_to_sample(
            timing, first_action, first_pos
        ))) begin
      directed_checks++;
      if (!seen || (taken != ACT_NONE)) begin
        report_error($sformatf(
                     "second edge %0d clocks after a %s: action %s, expected NONE",
                     gap,
                     action_name(
                         first_action
                     ),
                     action_name(
                         taken
                     )
                     ));
      end
    end
    if ((first_action == ACT_NONE) && (first_pos == 0) && (gap <= sample_clk(timing))) begin
      // ACT_NONE does not count as a synchronization: the second edge is taken
      directed_checks++;
      if (!seen || (taken != table_action(timing, gap, hs, 1'b0))) begin
        report_error($sformatf(
                     "edge after an e = 0 edge: action %s, table says %s",
                     action_name(
                         taken
                     ),
                     action_name(
                         table_action(timing, gap, hs, 1'b0)
                     )
                     ));
      end
    end
    repeat (quantum) tick();
    drv_level = RECESSIVE;
    run_tail(1);
  endtask

  task automatic second_edge_set(input timing_t timing);
    int bit_len;
    int sample_pos;
    int sjw_limit;
    int quantum;
    bit_len = bit_clks(timing);
    sample_pos = sample_clk(timing);
    sjw_limit = sjw_clks(timing);
    quantum = quanta_clks(timing);
    second_edge_case(timing, (sjw_limit < sample_pos) ? sjw_limit : sample_pos, 1'b0, 1'b0);
    second_edge_case(timing, sample_pos + 1, 1'b1, 1'b0);
    if (bit_len > LONG_BIT_CLOCKS) return;
    if (sjw_limit + 1 <= sample_pos) second_edge_case(timing, sjw_limit + 1, 1'b0, 1'b0);
    second_edge_case(timing, bit_len - 1, 1'b0, 1'b0);
    if (bit_len - sjw_limit - 1 > sample_pos) begin
      second_edge_case(timing, bit_len - sjw_limit - 1, 1'b0, 1'b0);
    end
    second_edge_case(timing, quantum, 1'b1, 1'b0);
    second_edge_case(timing, 0, 1'b0, 1'b0);
    second_edge_case(timing, sample_pos / 2, 1'b0, 1'b1);
  endtask

  // Dominant across the sample clock, recessive for P + 1 clocks, then an edge: ignored
  task automatic prev_dominant_case(input timing_t timing, input logic hs_after);
    sync_action_e taken;
    bit seen;
    int quantum;
    int sample_pos;
    quantum = quanta_clks(timing);
    sample_pos = sample_clk(timing);
    do_reset(timing, CASE_RESET_CLOCKS);
    drv_hs = 1'b0;
    drv_txdom = 1'b0;
    walk_to_position(0);
    drv_level = DOMINANT;
    // An edge at position 0 is e = 0: no synchronization
    repeat (sample_pos + 1) tick();
    drv_level = RECESSIVE;
    repeat (quantum + 1) tick();
    drv_hs = hs_after;
    edge_clock(seen, taken);
    directed_checks++;
    if (!seen || (taken != ACT_NONE)) begin
      report_error($sformatf(
                   "edge after a dominant sample: action %s, expected NONE", action_name(taken)));
    end
    repeat (quantum) tick();
    drv_level = RECESSIVE;
    run_tail(1);
  endtask

  function automatic int pick_target(input int bit_len);
    int quantum;
    int sample_pos;
    int sjw_limit;
    quantum = int'(derived.prescaler);
    sample_pos = int'(derived.sp_pos);
    sjw_limit = int'(derived.sjw_clks);
    case (urand(
        11
    ))
      0: return 0;
      1: return urand(quantum - 1);
      2: return sample_pos;
      3: return sjw_limit + urand(2) - 1;
      4: return bit_len - sjw_limit + urand(2) - 1;
      5: return sjw_limit + (urand(1) ? quantum : -quantum);
      6: return bit_len - 1;
      7: return sample_pos + 1;
      default: return urand(bit_len - 1);
    endcase
  endfunction

  // Random bus, synchronization enables and transmit level; timing changes at bit ends and
  // resets in operation. Realistic mode moves hs_enable only at sample points and tx_dominant
  // only after transmit points; hostile mode toggles both at any clock.
  task automatic random_run(input int run_clocks, input bit hostile, input bit with_resets,
                            input bit start_with_reset);
    logic level;
    int held;
    int hold_target;
    int target_pos;
    int reset_left;
    int quantum;
    int bit_len;
    int sjw_limit;
    longint end_cycle;
    if (start_with_reset) begin
      do_reset(random_timing(), 1 + urand(2));
      drv_hs = 1'(urand(1));
      drv_txdom = 1'b0;
    end
    level = drv_level;
    held = 0;
    hold_target = 0;
    target_pos = -1;
    reset_left = 0;
    end_cycle = cycle + run_clocks;
    while (cycle < end_cycle) begin
      quantum   = int'(derived.prescaler);
      bit_len   = int'(derived.bit_last) + 1;
      sjw_limit = int'(derived.sjw_clks);
      if ((reset_left == 0) && with_resets && (urand(RESET_ONE_IN) == 0)) begin
        reset_left = 1 + urand(MAX_RESET_HOLD - 1);
        resets_applied++;
        if (urand(1) == 1) request_timing(random_timing());
      end
      drv_rst_n = (reset_left == 0);
      if (reset_left > 0) begin
        // The filter comes out of reset recessive
        level = RECESSIVE;
        held = 0;
        hold_target = quantum + 1;
        target_pos = -1;
        if (!hostile) begin
          drv_hs = 1'b0;
          drv_txdom = 1'b0;
        end
      end else if (held >= quantum + 1) begin
        if ((level == RECESSIVE) && (target_pos >= 0)) begin
          if ((int'(exp_position_nxt) == target_pos) || (held > TARGET_WAIT_BITS * bit_len)) begin
            level = DOMINANT;
            held  = 0;
          end
        end else if (held >= hold_target) begin
          level = ~level;
          held  = 0;
        end
        if (held == 0) begin
          target_pos = -1;
          case (urand(
              9
          ))
            0, 1, 2, 3: begin
              // A remote node's bits: whole bits off by up to SJW and two quanta
              hold_target = (1 + urand(REMOTE_BITS_MAX - 1)) * bit_len +
                  urand_between(-(sjw_limit + 2 * quantum), sjw_limit + 2 * quantum);
            end
            4, 5, 6: hold_target = urand_between(quantum + 1, 2 * bit_len);
            default: begin
              hold_target = quantum + 1 + urand(bit_len);
              if (level == DOMINANT) target_pos = pick_target(bit_len);
            end
          endcase
          if (hold_target < quantum + 1) hold_target = quantum + 1;
        end
      end
      drv_level = level;
      if (hostile) begin
        if (urand(HOSTILE_HS_ONE_IN - 1) == 0) drv_hs = ~drv_hs;
        if (urand(HOSTILE_TX_ONE_IN - 1) == 0) drv_txdom = ~drv_txdom;
      end else begin
        // bus_mon levels change at the end of the sample clock; o_can_tx after o_tx_point
        if (exp_sample_now && (urand(MONITOR_HS_ONE_IN - 1) == 0)) drv_hs = ~drv_hs;
        if (exp_tx_point) drv_txdom = 1'(urand(1));
      end
      if ((timing_requests == timing_commits) && (urand(TIMING_CHANGE_ONE_IN) == 0)) begin
        request_timing(random_timing());
      end
      tick();
      held++;
      if (reset_left > 0) reset_left--;
    end
    drv_rst_n = 1'b1;
  endtask

  // Reset at a random clock of a random run: mid-bit, on edges, sample clocks and bit ends
  task automatic reset_case();
    int hold;
    int guard;
    hold = 1 + urand(MAX_RESET_HOLD - 1);
    random_run(urand_between(1, RESET_LEAD_CLOCKS_MAX), 1'(urand(1)), 1'b0, 1'b1);
    guard = TAIL_GUARD_BITS * (int'(derived.bit_last) + 1);
    // Sometimes wait for a chosen kind of clock before resetting
    case (urand(
        4
    ))
      0: begin
        while ((exp_position_nxt != derived.sp_pos) && (guard > 0)) begin
          tick();
          guard--;
        end
      end
      1: begin
        while ((exp_position_nxt != derived.bit_last) && (guard > 0)) begin
          tick();
          guard--;
        end
      end
      2: begin
        // Reset in the edge clock itself
        drv_level = RECESSIVE;
        repeat (int'(derived.prescaler) + 1) tick();
        drv_level = DOMINANT;
      end
      default: ;
    endcase
    if (urand(1) == 1) request_timing(random_timing());
    drv_rst_n = 1'b0;
    repeat (hold) tick();
    drv_rst_n = 1'b1;
    drv_level = RECESSIVE;
    resets_applied++;
    random_run(urand_between(RESET_TAIL_CLOCKS_MIN, RESET_TAIL_CLOCKS_MAX), 1'(urand(1)), 1'b0,
               1'b0);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    timing_t sets[$];
    int prescalers[4];
    int seed_draw;
    bench_started = 1'b0;
    drv_rst_n = 1'b0;
    drv_level = RECESSIVE;
    drv_hs = 1'b0;
    drv_txdom = 1'b0;
    group = GRP_SWEEP;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_draw = $urandom(seed);
    $display("tb_timing: seed %0d", seed);

    // Leave the random initial state through reset
    tick();
    bench_started = 1'b1;
    do_reset(
        make_timing(
        DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW),
        START_RESET_CLOCKS);

    prescalers = '{1, 2, DEFAULT_PRESCALER, WIDE_PRESCALER};
    foreach (prescalers[i]) begin
      sets.push_back(
          make_timing(
          prescalers[i], DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2, DEFAULT_SJW));
      sets.push_back(make_timing(prescalers[i], PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 1));
      sets.push_back(make_timing(prescalers[i], PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, 2));
      sets.push_back(make_timing(
                     prescalers[i], PROP_SEG_MAX, PHASE_SEG1_MAX, PHASE_SEG2_MAX, SJW_MAX));
    end

    // The directed groups with triple sampling off, then on
    for (int sam_pass = SAM_SET_OFF; sam_pass <= SAM_SET_ON; sam_pass++) begin
      sam_setting = sam_pass;
      $display("tb_timing: directed groups with triple sampling %s", sam_pass ? "on" : "off");

      group = GRP_SWEEP;
      foreach (sets[i]) sweep_set(sets[i]);

      group = GRP_SJW_LIMIT;
      foreach (sets[i]) sjw_limit_set(sets[i]);
      for (int i = 0; i < RANDOM_SETS_SJW; i++) sjw_limit_set(random_timing());

      group = GRP_SAMPLE_CLOCK;
      foreach (sets[i]) sample_clock_set(sets[i]);

      group = GRP_TX_RULE;
      foreach (sets[i]) tx_rule_set(sets[i]);

      group = GRP_SECOND_EDGE;
      foreach (sets[i]) second_edge_set(sets[i]);

      group = GRP_PREV_DOMINANT;
      foreach (sets[i]) begin
        prev_dominant_case(sets[i], 1'b0);
        if (bit_clks(sets[i]) <= LONG_BIT_CLOCKS) prev_dominant_case(sets[i], 1'b1);
      end
    end

    // Random runs: triple sampling drawn for every timing set
    sam_setting = SAM_SET_RANDOM;
    group = GRP_STROBE_ORDER;
    for (int i = 0; i < STROBE_RUNS; i++) random_run(STROBE_RUN_CLOCKS, 1'b0, 1'b0, 1'b1);

    group = GRP_RANDOM;
    for (int i = 0; i < RANDOM_RUNS; i++) random_run(RANDOM_RUN_CLOCKS, 1'(i % 2), 1'b1, 1'b1);

    group = GRP_RESET;
    for (int i = 0; i < RESET_CASES; i++) reset_case();

    $display("tb_timing: %0d clocks compared, %0d edges, %0d directed action checks",
             clocks_checked, edges_checked, directed_checks);
    $display("tb_timing: %0d relative timing checks, %0d transmit/sample alternations",
             relative_checks, alternations);
    $display("tb_timing: %0d resets, %0d timing sets loaded", resets_applied, timing_changes);
    for (int i = 0; i < GROUP_COUNT; i++) begin
      $display("tb_timing: group %-48s edges %0d", group_name(i), group_edges[i]);
    end
    for (int i = 0; i < CLASS_COUNT; i++) begin
      $display("tb_timing: class %-48s edges %0d", class_name(i), class_edges[i]);
    end
    $display("tb_timing: |e| = SJWP-1 / SJWP / SJWP+1 / SJWP-P / SJWP+P late  %0d %0d %0d %0d %0d",
             boundary_edges[SIGN_LATE][0], boundary_edges[SIGN_LATE][1],
             boundary_edges[SIGN_LATE][2], boundary_edges[SIGN_LATE][3],
             boundary_edges[SIGN_LATE][4]);
    $display("tb_timing: |e| = SJWP-1 / SJWP / SJWP+1 / SJWP-P / SJWP+P early %0d %0d %0d %0d %0d",
             boundary_edges[SIGN_EARLY][0], boundary_edges[SIGN_EARLY][1],
             boundary_edges[SIGN_EARLY][2], boundary_edges[SIGN_EARLY][3],
             boundary_edges[SIGN_EARLY][4]);
    $display("tb_timing: %0d sample values compared", sam_value_checks);
    for (int i = 0; i < SAM_CLASS_COUNT; i++) begin
      $display("tb_timing: triple sampling %-48s samples %0d", sam_class_name(i), sam_samples[i]);
      if (sam_samples[i] == 0) begin
        report_error($sformatf("no sample clock of kind: %s", sam_class_name(i)));
      end
    end
    for (int i = 0; i < CLASS_COUNT; i++) begin
      if (class_edges[i] == 0) report_error($sformatf("no edge of class: %s", class_name(i)));
    end
    for (int i = 0; i < GROUP_COUNT; i++) begin
      if (group_edges[i] == 0) report_error($sformatf("no edge in group: %s", group_name(i)));
    end
    $display("RESULT tb_timing cases=%0d errors=%0d", edges_checked, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_timing: %0d errors", errors);
  end

  // Bench invariants on the interface as the filter defines it
  a_fall_is_dominant :
  assert property (@(posedge clk) rx_fall |-> (rx_level == DOMINANT))
  else report_error("bench: rx_fall without a dominant rx_level");
  a_dut_strobes_exclusive :
  assert property (@(posedge clk) disable iff (!state_valid) !(tx_point && sample_point))
  else report_error("o_tx_point and o_sample_point together");

endmodule
