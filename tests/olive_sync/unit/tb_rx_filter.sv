// Unit test of olive_sync_rx_filter: glitch removal, fixed delay, fall strobe and pending flag
// against a reference model of the glitch rule, for prescalers 1, 2, 5 and 255, filtering the
// synchronized pin and, in internal loopback, the transmit level while the pin is ignored.
module tb_rx_filter;
  import olive_sync_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CLOCKS = 6000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int NUM_PRESCALERS = 4;
  localparam int PRESCALER_LARGE = PRESCALER_MAX;
  localparam int PRESCALER_LIST[NUM_PRESCALERS] = '{1, 2, DEFAULT_PRESCALER, PRESCALER_LARGE};
  localparam int RESET_CLOCKS = 3;
  localparam int START_CLOCKS = 20;
  localparam int EXHAUSTIVE_LIMIT = 16;
  localparam int SAMPLED_POINTS = 8;
  localparam int RANDOM_SEGMENTS = 600;
  localparam int CLEAN_SEGMENTS = 150;
  localparam int MIXED_SEGMENTS = 3000;
  localparam int MIXED_PRESCALER_SMALL = 16;
  localparam int RESET_PER_MILLE = 10;
  localparam int PRESCALER_CHANGE_PER_MILLE = 30;
  localparam int PER_MILLE = 1000;
  localparam int MAX_RESET_CLOCKS = 3;
  localparam int LONG_RUN_FACTOR = 4;
  localparam int FAR_SEPARATION = 3;
  localparam int LOOPBACK_CHANGE_PER_MILLE = 20;
  localparam int NOISE_PER_MILLE = 500;

  // Reference model of the glitch rule: the count holds the consecutive samples that differ from
  // the level; the level takes the sample in the clock where it has been seen P + 1 times in a
  // row (the count already P), so o_rx_level shows it from the next clock.
  class rx_filter_model;
    logic level_r;
    logic fall_r;
    int unsigned count_r;
    bit known;

    function new();
      level_r = RECESSIVE;
      fall_r  = 1'b0;
      count_r = 0;
      known   = 1'b0;
    endfunction

    function void step(logic rst_n, logic filter_input, int unsigned prescaler);
      logic level_nxt;
      int unsigned count_nxt;
      if (!rst_n) begin
        level_r = RECESSIVE;
        fall_r  = 1'b0;
        count_r = 0;
        known   = 1'b1;
        return;
      end
      level_nxt = level_r;
      if (filter_input == level_r) begin
        count_nxt = 0;
      end else if (count_r >= prescaler) begin
        level_nxt = filter_input;
        count_nxt = 0;
      end else begin
        count_nxt = count_r + 1;
      end
      fall_r  = (level_r == RECESSIVE) && (level_nxt == DOMINANT);
      level_r = level_nxt;
      count_r = count_nxt;
    endfunction

    function logic pending();
      return count_r != 0;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  // The stimulus drives the selected source; the other one carries noise that must be ignored
  logic filter_input;
  logic loopback;
  logic noise;
  logic rx_sync;
  logic tx_level;
  // Both sources driven apart, with the selection switching, for the mixed stream
  logic sources_apart;
  logic pin_drive;
  logic tx_drive;
  logic [FIELD_W-1:0] prescaler;
  logic rx_level;
  logic rx_fall;
  logic pending;

  rx_filter_model model;
  int unsigned cases = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned clock_count = 0;
  int unsigned tick_count = 0;
  bit assertions_on = 1'b0;
  int seed;

  // Outputs seen in the clocks of the latest played waveform; index 0 is its first clock
  logic level_trace[$];
  logic fall_trace[$];
  logic pending_trace[$];

  olive_sync_rx_filter u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_sync     (rx_sync),
      .i_tx_level    (tx_level),
      .i_loopback    (loopback),
      .i_prescaler   (prescaler),
      .i_config_fault(1'b0),
      .o_rx_level    (rx_level),
      .o_rx_fall     (rx_fall),
      .o_pending     (pending)
  );

  assign rx_sync  = sources_apart ? pin_drive : (loopback ? noise : filter_input);
  assign tx_level = sources_apart ? tx_drive : (loopback ? filter_input : noise);

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // A hang is a failure
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR tb_rx_filter watchdog: %0d clocks without finishing", clock_count);
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR tb_rx_filter clock %0d (P %0d): %s", tick_count, prescaler, what);
    end
  endfunction

  // One clock: the rising edge in between has clocked the unit with the inputs set at the
  // previous falling edge; the model steps on the same inputs and every output is compared.
  task automatic tick();
    logic rst_n_now;
    logic filter_input_now;
    logic rx_sync_now;
    logic tx_level_now;
    logic loopback_now;
    int unsigned prescaler_now;
    rst_n_now = rst_n;
    // From the drive itself: the continuous assignments settle only after this statement
    rx_sync_now = sources_apart ? pin_drive : (loopback ? noise : filter_input);
    tx_level_now = sources_apart ? tx_drive : (loopback ? filter_input : noise);
    loopback_now = loopback;
    // Internal loopback filters the transmit level, otherwise the synchronized pin
    filter_input_now = loopback_now ? tx_level_now : rx_sync_now;
    prescaler_now = int'(prescaler);
    @(negedge clk);
    tick_count++;
    if ($urandom_range(PER_MILLE - 1) < NOISE_PER_MILLE) noise = ~noise;
    model.step(rst_n_now, filter_input_now, prescaler_now);
    if (model.known) begin
      checks++;
      if (rx_level !== model.level_r) begin
        report_error($sformatf(
                     "o_rx_level expected %b got %b (filter input %b, rst_n %b)",
                     model.level_r,
                     rx_level,
                     filter_input_now,
                     rst_n_now
                     ));
      end
      if (rx_fall !== model.fall_r) begin
        report_error($sformatf(
                     "o_rx_fall expected %b got %b (filter input %b, rst_n %b)",
                     model.fall_r,
                     rx_fall,
                     filter_input_now,
                     rst_n_now
                     ));
      end
      if (pending !== model.pending()) begin
        report_error($sformatf(
                     "o_pending expected %b got %b (model count %0d, filter input %b)",
                     model.pending(),
                     pending,
                     model.count_r,
                     filter_input_now
                     ));
      end
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic record();
    level_trace.push_back(rx_level);
    fall_trace.push_back(rx_fall);
    pending_trace.push_back(pending);
  endtask

  // Drives runs of the given lengths, alternating from first_level, then tail clocks of the next
  // level in the alternation, recording the outputs of every clock.
  task automatic play(logic first_level, int lengths[$], int tail);
    logic value;
    value = first_level;
    level_trace.delete();
    fall_trace.delete();
    pending_trace.delete();
    foreach (lengths[i]) begin
      filter_input = value;
      if (i == 0) record();
      for (int clock = 0; clock < lengths[i]; clock++) begin
        tick();
        record();
      end
      value = ~value;
    end
    filter_input = value;
    for (int clock = 0; clock < tail; clock++) begin
      tick();
      record();
    end
  endtask

  // Holds the input at the filtered level until no transition is being qualified
  task automatic settle();
    filter_input = model.level_r;
    ticks(int'(prescaler) + RESET_CLOCKS);
  endtask

  task automatic apply_reset(int clocks);
    rst_n = 1'b0;
    ticks(clocks);
    rst_n = 1'b1;
  endtask

  // Brings the filtered level to the given value
  task automatic force_level(logic level);
    int lengths[$];
    settle();
    if (model.level_r != level) begin
      lengths.push_back(2 * int'(prescaler) + RESET_CLOCKS);
      play(level, lengths, 0);
    end
  endtask

  // Checks the recorded level trace: old_level before first_new, new_level from first_new up to
  // and including last_new, old_level after it (last_new < 0: new to the end). first_new < 0
  // means the level never changes.
  task automatic expect_level(string name, logic old_level, int first_new, int last_new);
    for (int k = 0; k < level_trace.size(); k++) begin
      logic expected;
      expected = old_level;
      if ((first_new >= 0) && (k >= first_new) && ((last_new < 0) || (k <= last_new))) begin
        expected = ~old_level;
      end
      if (level_trace[k] !== expected) begin
        report_error($sformatf(
                     "%s: o_rx_level in clock %0d of the case is %b, expected %b",
                     name,
                     k,
                     level_trace[k],
                     expected
                     ));
        break;
      end
    end
  endtask

  // Checks that o_rx_fall is high exactly in the given clocks of the case
  task automatic expect_falls(string name, int fall_clocks[$]);
    for (int k = 0; k < fall_trace.size(); k++) begin
      logic expected;
      expected = 1'b0;
      foreach (fall_clocks[i]) if (fall_clocks[i] == k) expected = 1'b1;
      if (fall_trace[k] !== expected) begin
        report_error($sformatf(
                     "%s: o_rx_fall in clock %0d of the case is %b, expected %b",
                     name,
                     k,
                     fall_trace[k],
                     expected
                     ));
        break;
      end
    end
  endtask

  // Checks that o_pending is high exactly in clocks first .. last of the case
  task automatic expect_pending(string name, int first, int last);
    for (int k = 0; k < pending_trace.size(); k++) begin
      logic expected;
      expected = (k >= first) && (k <= last);
      if (pending_trace[k] !== expected) begin
        report_error($sformatf(
                     "%s: o_pending in clock %0d of the case is %b, expected %b",
                     name,
                     k,
                     pending_trace[k],
                     expected
                     ));
        break;
      end
    end
  endtask

  // A real edge: the sample shows the new level from clock 0, the level takes it in clock P
  // and o_rx_level shows it from clock P + 1; pending during clocks 1 .. P.
  task automatic case_edge(logic new_level);
    int lengths[$];
    int falls[$];
    int p_value;
    string name;
    p_value = int'(prescaler);
    name = $sformatf("edge to %b", new_level);
    force_level(~new_level);
    lengths.push_back(2 * p_value + RESET_CLOCKS);
    play(new_level, lengths, 0);
    expect_level(name, ~new_level, p_value + 1, -1);
    expect_pending(name, 1, p_value);
    if (new_level == DOMINANT) falls.push_back(p_value + 1);
    expect_falls(name, falls);
    cases++;
  endtask

  // A pulse of width samples from a settled level: removed up to P samples, passed with its
  // width kept from P + 1 on
  task automatic case_pulse(logic pulse_level, int width);
    int lengths[$];
    int falls[$];
    int p_value;
    string name;
    p_value = int'(prescaler);
    name = $sformatf("pulse of %0d samples to %b", width, pulse_level);
    force_level(~pulse_level);
    lengths.push_back(width);
    play(pulse_level, lengths, 2 * p_value + RESET_CLOCKS);
    if (width <= p_value) begin
      expect_level(name, ~pulse_level, -1, -1);
      expect_pending(name, 1, width);
    end else begin
      expect_level(name, ~pulse_level, p_value + 1, p_value + width);
      if (pulse_level == DOMINANT) falls.push_back(p_value + 1);
      else falls.push_back(p_value + width + 1);
    end
    expect_falls(name, falls);
    cases++;
  endtask

  // A glitch back to the old level starting after clocks after a real edge and lasting glitch
  // clocks: the edge reaches the level at after + glitch + P instead of P while after <= P; a
  // later glitch is a short pulse on the new level and is removed.
  task automatic case_glitch_after(logic new_level, int after, int glitch);
    int lengths[$];
    int falls[$];
    int p_value;
    int taken;
    string name;
    p_value = int'(prescaler);
    name = $sformatf("edge to %b, glitch %0d clocks after it, %0d long", new_level, after, glitch);
    force_level(~new_level);
    lengths.push_back(after);
    lengths.push_back(glitch);
    lengths.push_back(2 * p_value + RESET_CLOCKS);
    play(new_level, lengths, 0);
    taken = (after <= p_value) ? (after + glitch + p_value) : p_value;
    expect_level(name, ~new_level, taken + 1, -1);
    if (new_level == DOMINANT) falls.push_back(taken + 1);
    expect_falls(name, falls);
    cases++;
  endtask

  // A glitch to the new level, then separation samples of the old level, then the real edge:
  // with at least one sample between them the glitch has no effect on the edge.
  task automatic case_glitch_before(logic new_level, int glitch, int separation);
    int lengths[$];
    int falls[$];
    int p_value;
    int edge_clock;
    string name;
    p_value = int'(prescaler);
    name =
        $sformatf("glitch of %0d to %b, %0d samples before an edge", glitch, new_level, separation);
    force_level(~new_level);
    lengths.push_back(glitch);
    lengths.push_back(separation);
    lengths.push_back(2 * p_value + RESET_CLOCKS);
    play(new_level, lengths, 0);
    edge_clock = glitch + separation;
    expect_level(name, ~new_level, edge_clock + p_value + 1, -1);
    if (new_level == DOMINANT) falls.push_back(edge_clock + p_value + 1);
    expect_falls(name, falls);
    cases++;
  endtask

  // Widths to try: all of 1 .. limit when small, else the ends, the middle and random ones
  function automatic void pick_points(int limit, ref int points[$]);
    points.delete();
    if (limit <= EXHAUSTIVE_LIMIT) begin
      for (int value = 1; value <= limit; value++) points.push_back(value);
    end else begin
      points.push_back(1);
      points.push_back(2);
      points.push_back(limit / 2);
      points.push_back(limit - 1);
      points.push_back(limit);
      for (int i = 0; i < SAMPLED_POINTS; i++) points.push_back($urandom_range(limit, 1));
    end
  endfunction

  // Random run length around the prescaler: glitches, the threshold and real bits
  function automatic int random_length(int p_value);
    int choice;
    choice = $urandom_range(9);
    if (choice < 4) return $urandom_range(p_value, 1);
    if (choice == 4) return p_value;
    if (choice == 5) return p_value + 1;
    if (choice == 6) return p_value + 2;
    return $urandom_range(LONG_RUN_FACTOR * p_value + 1, p_value + 1);
  endfunction

  // Random runs with random resets in operation; with allow_change the prescaler is changed
  // at random, only while no transition is being qualified, as the configuration unit does.
  task automatic random_stream(int segments, bit allow_change);
    for (int segment = 0; segment < segments; segment++) begin
      int length;
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
        rst_n = 1'b0;
        ticks($urandom_range(MAX_RESET_CLOCKS, 1));
        rst_n = 1'b1;
        cases++;
      end
      if (allow_change && (model.count_r == 0) && ($urandom_range(
              PER_MILLE - 1
          ) < PRESCALER_CHANGE_PER_MILLE)) begin
        prescaler = FIELD_W'($urandom_range(MIXED_PRESCALER_SMALL, PRESCALER_MIN));
        if ($urandom_range(3) == 0) prescaler = FIELD_W'($urandom_range(PRESCALER_MAX, 1));
        cases++;
      end
      length = random_length(int'(prescaler));
      filter_input = ~filter_input;
      ticks(length);
      cases++;
    end
  endtask

  // Runs of at least P + 1 samples: o_rx_level is the input delayed by exactly P + 1 clocks
  task automatic clean_stream(int segments);
    logic history [$];
    int   p_value;
    p_value = int'(prescaler);
    settle();
    for (int segment = 0; segment < segments; segment++) begin
      int length;
      length = $urandom_range(LONG_RUN_FACTOR * p_value + 1, p_value + 1);
      filter_input = ~filter_input;
      for (int clock = 0; clock < length; clock++) begin
        history.push_back(filter_input);
        tick();
        if (history.size() > p_value) begin
          logic delayed;
          delayed = history.pop_front();
          if (rx_level !== delayed) begin
            report_error($sformatf(
                         "clean stream: o_rx_level %b, input of %0d clocks before %b",
                         rx_level,
                         p_value + 1,
                         delayed
                         ));
          end
        end
      end
      cases++;
    end
  endtask

  task automatic run_prescaler(int p_value);
    int afters[$];
    int glitches[$];
    int separations[$];
    logic level;
    rst_n = 1'b0;
    prescaler = FIELD_W'(p_value);
    ticks(RESET_CLOCKS);
    rst_n = 1'b1;
    tick();
    $display("tb_rx_filter: prescaler %0d", p_value);

    for (int polarity = 0; polarity < 2; polarity++) begin
      level = (polarity == 0) ? DOMINANT : RECESSIVE;
      case_edge(level);
      for (int width = 1; width <= p_value + 2; width++) case_pulse(level, width);
      case_pulse(level, 2 * p_value + 1);
      pick_points(p_value + 1, afters);
      pick_points(p_value, glitches);
      foreach (afters[i]) foreach (glitches[j]) case_glitch_after(level, afters[i], glitches[j]);
      separations.delete();
      separations.push_back(1);
      separations.push_back(2);
      separations.push_back(p_value);
      separations.push_back(p_value + 1);
      foreach (glitches[j])
      foreach (separations[i]) begin
        case_glitch_before(level, glitches[j], separations[i]);
      end
    end

    // A real edge far from a glitch on either side is unaffected
    for (int polarity = 0; polarity < 2; polarity++) begin
      int lengths[$];
      int falls  [$];
      level = (polarity == 0) ? DOMINANT : RECESSIVE;
      force_level(~level);
      lengths.push_back(p_value);
      lengths.push_back(FAR_SEPARATION * p_value);
      lengths.push_back(FAR_SEPARATION * p_value);
      lengths.push_back(p_value);
      lengths.push_back(FAR_SEPARATION * p_value);
      play(level, lengths, 0);
      expect_level("edge between distant glitches", ~level, 5 * p_value + 1, -1);
      cases++;
    end

    settle();
    random_stream(RANDOM_SEGMENTS, 1'b0);
    clean_stream(CLEAN_SEGMENTS);
  endtask

  // Pin and transmit level as independent random runs, the selection switching at random
  // clocks, resets in operation: the model filters whichever source is selected in each clock
  task automatic switch_stream(int segments);
    sources_apart = 1'b1;
    pin_drive = filter_input;
    tx_drive = filter_input;
    for (int segment = 0; segment < segments; segment++) begin
      int length;
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
        rst_n = 1'b0;
        ticks($urandom_range(MAX_RESET_CLOCKS, 1));
        rst_n = 1'b1;
        cases++;
      end
      length = random_length(int'(prescaler));
      if ($urandom_range(1) == 0) pin_drive = ~pin_drive;
      else tx_drive = ~tx_drive;
      for (int clock = 0; clock < length; clock++) begin
        if ($urandom_range(PER_MILLE - 1) < LOOPBACK_CHANGE_PER_MILLE) begin
          loopback = ~loopback;
          cases++;
        end
        tick();
      end
      cases++;
    end
    filter_input  = loopback ? tx_drive : pin_drive;
    sources_apart = 1'b0;
  endtask

  initial begin
    rst_n = 1'b1;
    loopback = 1'b0;
    noise = RECESSIVE;
    sources_apart = 1'b0;
    pin_drive = RECESSIVE;
    tx_drive = RECESSIVE;
    filter_input = RECESSIVE;
    prescaler = FIELD_W'(DEFAULT_PRESCALER);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    $display("tb_rx_filter: seed %0d", seed);

    // Random initial state: run on a random stream, then check the reset values
    for (int clock = 0; clock < START_CLOCKS; clock++) begin
      filter_input = 1'($urandom_range(1));
      loopback = 1'($urandom_range(1));
      tick();
    end
    loopback = 1'b0;
    rst_n = 1'b0;
    tick();
    if ((rx_level !== RECESSIVE) || (rx_fall !== 1'b0) || (pending !== 1'b0)) begin
      report_error(
          $sformatf(
          "reset values: o_rx_level %b o_rx_fall %b o_pending %b", rx_level, rx_fall, pending));
    end
    rst_n = 1'b1;
    cases++;
    assertions_on = 1'b1;

    foreach (PRESCALER_LIST[i]) run_prescaler(PRESCALER_LIST[i]);
    // Internal loopback: the same cases on the transmit level, the pin carrying noise
    loopback = 1'b1;
    $display("tb_rx_filter: internal loopback");
    foreach (PRESCALER_LIST[i]) run_prescaler(PRESCALER_LIST[i]);
    loopback  = 1'b0;

    // Reset in the middle of a qualified transition and of a dominant level
    prescaler = FIELD_W'(DEFAULT_PRESCALER);
    settle();
    force_level(RECESSIVE);
    filter_input = DOMINANT;
    ticks(DEFAULT_PRESCALER - 1);
    apply_reset(1);
    ticks(2 * DEFAULT_PRESCALER + RESET_CLOCKS);
    cases++;
    apply_reset(1);
    ticks(2 * DEFAULT_PRESCALER + RESET_CLOCKS);
    cases++;

    // Prescaler changes between transitions, and mixed random streams
    random_stream(MIXED_SEGMENTS, 1'b1);
    settle();
    loopback = 1'b1;
    random_stream(MIXED_SEGMENTS, 1'b1);
    settle();
    for (int i = 0; i < 2; i++) begin
      prescaler = FIELD_W'((i == 0) ? 1 : DEFAULT_PRESCALER);
      switch_stream(MIXED_SEGMENTS);
      loopback = 1'b0;
      settle();
    end

    $display("tb_rx_filter: %0d clock compares", checks);
    $display("RESULT tb_rx_filter cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_rx_filter: %0d errors", errors);
  end

  // Values of the previous clock, for the assertions
  logic rst_n_before;
  logic filter_input_before;
  logic rx_level_before;
  logic selected_input;

  assign selected_input = loopback ? tx_level : rx_sync;

  always @(posedge clk) begin
    rst_n_before <= rst_n;
    filter_input_before <= selected_input;
    rx_level_before <= rx_level;
  end

  // Independent of the model: the fall strobe marks the first dominant clock, the level changes
  // only to the latest sample, and reset gives the reset values.
  a_fall_is_dominant :
  assert property (@(posedge clk) disable iff (!assertions_on) rx_fall |-> rx_level == DOMINANT)
  else report_error("assertion: o_rx_fall high with o_rx_level recessive");

  a_fall_is_first :
  assert property (@(posedge clk) disable iff (!assertions_on)
                   rx_fall |-> rx_level_before == RECESSIVE)
  else report_error("assertion: o_rx_fall high in a later dominant clock");

  a_fell_has_strobe :
  assert property (@(posedge clk) disable iff (!assertions_on)
                   (rx_level == DOMINANT) && (rx_level_before == RECESSIVE) |-> rx_fall)
  else report_error("assertion: o_rx_level fell without o_rx_fall");

  a_change_to_sample :
  assert property (@(posedge clk) disable iff (!assertions_on)
                   (rx_level != rx_level_before) && rst_n_before
                   |-> filter_input_before == rx_level)
  else report_error("assertion: o_rx_level changed to a value the latest sample does not show");

  a_reset_values :
  assert property (@(posedge clk) disable iff (!assertions_on)
                   !rst_n_before |-> (rx_level == RECESSIVE) && !rx_fall && !pending)
  else report_error("assertion: reset values wrong after a reset clock");

endmodule
