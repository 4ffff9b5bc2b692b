// Unit test of olive_sync_bus_mon: run of recessive sample values (hard sync enabled, bus idle)
// and the bus dominant timeout, against a reference model, for two small timeouts. The count
// takes the sample value and the timeout the filtered level; both are also driven apart.
module tb_bus_mon;
  import olive_sync_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CLOCKS = 1500000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int NUM_DUTS = 2;
  localparam int TIMEOUT_SMALL = 20;
  localparam int TIMEOUT_LEAST = DOM_TIMEOUT_MIN;
  localparam int START_CLOCKS = 30;
  localparam int RESET_CLOCKS = 2;
  localparam int BIT_CLOCKS = 5;
  localparam int MAX_BIT_CLOCKS = 9;
  localparam int SATURATION_SAMPLES = 40;
  localparam int GAP_CLOCKS = 3;
  localparam int LONG_RUN_FACTOR = 3;
  localparam int RANDOM_RUNS = 12000;
  localparam int RESET_PER_MILLE = 4;
  localparam int PER_MILLE = 1000;
  localparam int MAX_RESET_CLOCKS = 3;
  localparam int MAX_SHORT_RUN = 6;
  localparam int IDLE_RUN_BITS = 14;
  localparam int SPLIT_RUNS = 12000;
  localparam int SPLIT_FLIP_PER_MILLE = 300;

  // Reference model: recessive sample values counted in sample clocks, saturating at the idle
  // threshold; dominant clocks of the filtered level counted in every clock, saturating at
  // D + 1; the timeout level follows the (D + 1)-th consecutive dominant clock and ends after a
  // recessive clock.
  class bus_mon_model;
    int unsigned timeout_clocks;
    int unsigned recessive_count;
    int unsigned dominant_run;
    logic timeout_r;
    logic timeout_set_r;
    bit known;

    function new(int unsigned clocks);
      timeout_clocks = clocks;
      recessive_count = 0;
      dominant_run = 0;
      timeout_r = 1'b0;
      timeout_set_r = 1'b0;
      known = 1'b0;
    endfunction

    function void step(logic rst_n, logic sample_now, logic sample_value, logic rx_level);
      logic timeout_nxt;
      if (!rst_n) begin
        recessive_count = 0;
        dominant_run = 0;
        timeout_r = 1'b0;
        timeout_set_r = 1'b0;
        known = 1'b1;
        return;
      end
      if (sample_now) begin
        if (sample_value == DOMINANT) recessive_count = 0;
        else if (recessive_count < BUS_IDLE_BITS) recessive_count++;
      end
      if (rx_level == DOMINANT) begin
        if (dominant_run <= timeout_clocks) dominant_run++;
      end else begin
        dominant_run = 0;
      end
      timeout_nxt = (rx_level == DOMINANT) && (dominant_run > timeout_clocks);
      timeout_set_r = timeout_nxt && !timeout_r;
      timeout_r = timeout_nxt;
    endfunction

    function logic hs_enable();
      return recessive_count >= HS_ENABLE_BITS;
    endfunction

    function logic bus_idle();
      return recessive_count >= BUS_IDLE_BITS;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  logic sample_now;
  logic rx_level;
  // The sample value equals the filtered level unless a case drives it apart, as triple
  // sampling can make it differ from the level in the sample clock
  logic sample_value;
  logic split_value;
  logic sample_value_drive;
  logic [NUM_DUTS-1:0] hs_enable;
  logic [NUM_DUTS-1:0] bus_idle;
  logic [NUM_DUTS-1:0] dom_timeout;
  logic [NUM_DUTS-1:0] dom_timeout_set;

  bus_mon_model models[NUM_DUTS];
  int unsigned timeouts[NUM_DUTS];
  int unsigned cases = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned clock_count = 0;
  int unsigned tick_count = 0;
  bit assertions_on = 1'b0;
  int seed;

  // Outputs of the latest played dominant run; index 0 is its first dominant clock
  logic timeout_trace[NUM_DUTS][$];
  logic timeout_set_trace[NUM_DUTS][$];

  olive_sync_bus_mon #(
      .DOM_TIMEOUT_CLKS(TIMEOUT_SMALL)
  ) u_dut_small (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sample_now     (sample_now),
      .i_sample_value   (sample_value),
      .i_rx_level       (rx_level),
      .o_hs_enable      (hs_enable[0]),
      .o_bus_idle       (bus_idle[0]),
      .o_dom_timeout    (dom_timeout[0]),
      .o_dom_timeout_set(dom_timeout_set[0])
  );

  olive_sync_bus_mon #(
      .DOM_TIMEOUT_CLKS(TIMEOUT_LEAST)
  ) u_dut_least (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sample_now     (sample_now),
      .i_sample_value   (sample_value),
      .i_rx_level       (rx_level),
      .o_hs_enable      (hs_enable[1]),
      .o_bus_idle       (bus_idle[1]),
      .o_dom_timeout    (dom_timeout[1]),
      .o_dom_timeout_set(dom_timeout_set[1])
  );

  assign sample_value = split_value ? sample_value_drive : rx_level;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // A hang is a failure
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR tb_bus_mon watchdog: %0d clocks without finishing", clock_count);
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR tb_bus_mon clock %0d: %s", tick_count, what);
    end
  endfunction

  // One clock: the rising edge in between has clocked the units with the inputs set at the
  // previous falling edge; the models step on the same inputs and every output is compared.
  task automatic tick();
    logic rst_n_now;
    logic sample_now_now;
    logic rx_level_now;
    logic sample_value_now;
    rst_n_now = rst_n;
    sample_now_now = sample_now;
    rx_level_now = rx_level;
    // From the drive itself: the continuous assignment settles only after this statement
    sample_value_now = split_value ? sample_value_drive : rx_level;
    @(negedge clk);
    tick_count++;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      logic expected_hs;
      logic expected_idle;
      models[dut].step(rst_n_now, sample_now_now, sample_value_now, rx_level_now);
      if (!models[dut].known) continue;
      checks++;
      expected_hs   = models[dut].hs_enable();
      expected_idle = models[dut].bus_idle();
      if (hs_enable[dut] !== expected_hs) begin
        report_error($sformatf(
                     "D %0d: o_hs_enable expected %b got %b (model count %0d)",
                     timeouts[dut],
                     expected_hs,
                     hs_enable[dut],
                     models[dut].recessive_count
                     ));
      end
      if (bus_idle[dut] !== expected_idle) begin
        report_error($sformatf(
                     "D %0d: o_bus_idle expected %b got %b (model count %0d)",
                     timeouts[dut],
                     expected_idle,
                     bus_idle[dut],
                     models[dut].recessive_count
                     ));
      end
      if (dom_timeout[dut] !== models[dut].timeout_r) begin
        report_error($sformatf(
                     "D %0d: o_dom_timeout expected %b got %b (model run %0d)",
                     timeouts[dut],
                     models[dut].timeout_r,
                     dom_timeout[dut],
                     models[dut].dominant_run
                     ));
      end
      if (dom_timeout_set[dut] !== models[dut].timeout_set_r) begin
        report_error($sformatf(
                     "D %0d: o_dom_timeout_set expected %b got %b (model run %0d)",
                     timeouts[dut],
                     models[dut].timeout_set_r,
                     dom_timeout_set[dut],
                     models[dut].dominant_run
                     ));
      end
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic apply_reset(int clocks);
    rst_n = 1'b0;
    sample_now = 1'b0;
    ticks(clocks);
    rst_n = 1'b1;
  endtask

  // Checks the two levels of both units against a count of recessive samples
  task automatic expect_count(string name, int samples_done);
    logic expected_hs;
    logic expected_idle;
    expected_hs   = samples_done >= HS_ENABLE_BITS;
    expected_idle = samples_done >= BUS_IDLE_BITS;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if ((hs_enable[dut] !== expected_hs) || (bus_idle[dut] !== expected_idle)) begin
        report_error($sformatf(
                     "%s, D %0d, after %0d recessive samples: hs %b idle %b",
                     name,
                     timeouts[dut],
                     samples_done,
                     hs_enable[dut],
                     bus_idle[dut]
                     ));
      end
    end
  endtask

  // One bit of spacing clocks with its sample clock last; the levels are checked in every clock
  // against the number of samples taken before it.
  task automatic sample_bit(string name, logic level, int spacing, int samples_before,
                            bit dominant_between);
    for (int clock = 0; clock < spacing; clock++) begin
      sample_now = (clock == spacing - 1);
      rx_level   = sample_now ? level : (dominant_between ? DOMINANT : level);
      tick();
      if (clock < spacing - 1) expect_count(name, samples_before);
    end
    sample_now = 1'b0;
    rx_level   = RECESSIVE;
  endtask

  // A count of recessive samples from zero, then one dominant sample: the levels rise at the end
  // of the 10th and 11th sample clocks, saturate, and clear at the end of the dominant one.
  task automatic case_recessive_run(int count, int spacing, bit dominant_between);
    string name;
    int done;
    name = $sformatf(
        "%0d recessive samples every %0d clocks%s",
        count,
        spacing,
        dominant_between ? ", dominant between" : ""
    );
    sample_bit(name, DOMINANT, spacing, 0, 1'b0);
    tick();
    expect_count(name, 0);
    done = 0;
    for (int bit_index = 0; bit_index < count; bit_index++) begin
      sample_bit(name, RECESSIVE, spacing, done, dominant_between);
      done++;
      expect_count(name, done);
    end
    sample_now = 1'b1;
    rx_level   = DOMINANT;
    expect_count(name, done);
    tick();
    sample_now = 1'b0;
    rx_level   = RECESSIVE;
    expect_count(name, 0);
    cases++;
  endtask

  // A dominant run of length clocks between recessive clocks; both units' timeout level and
  // strobe are recorded and checked against their own D.
  task automatic case_dominant_run(int length);
    sample_now = 1'b0;
    rx_level   = RECESSIVE;
    ticks(GAP_CLOCKS);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      timeout_trace[dut].delete();
      timeout_set_trace[dut].delete();
    end
    rx_level = DOMINANT;
    for (int clock = 0; clock < length + GAP_CLOCKS; clock++) begin
      if (clock == length) rx_level = RECESSIVE;
      tick();
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        timeout_trace[dut].push_back(dom_timeout[dut]);
        timeout_set_trace[dut].push_back(dom_timeout_set[dut]);
      end
    end
    // Trace entry k is the clock after dominant clock k
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      int limit;
      limit = int'(timeouts[dut]);
      for (int k = 0; k < length + GAP_CLOCKS; k++) begin
        logic expected_level;
        logic expected_set;
        expected_level = (length > limit) && (k >= limit) && (k < length);
        expected_set   = (length > limit) && (k == limit);
        if ((timeout_trace[dut][k] !== expected_level) ||
            (timeout_set_trace[dut][k] !== expected_set)) begin
          report_error($sformatf(
                       {
                         "dominant run of %0d, D %0d: clock %0d after the run start: ",
                         "level %b set %b, expected %b %b"
                       },
                       length,
                       limit,
                       k + 1,
                       timeout_trace[dut][k],
                       timeout_set_trace[dut][k],
                       expected_level,
                       expected_set
                       ));
          break;
        end
      end
    end
    cases++;
  endtask

  // Two long dominant runs separated by gap recessive clocks: a new rise and strobe each time
  task automatic case_dominant_gap(int gap);
    int rises  [NUM_DUTS];
    int length;
    length = LONG_RUN_FACTOR * TIMEOUT_SMALL;
    foreach (rises[dut]) rises[dut] = 0;
    rx_level = DOMINANT;
    for (int run = 0; run < 2; run++) begin
      for (int clock = 0; clock < length + gap; clock++) begin
        rx_level = (clock < length) ? DOMINANT : RECESSIVE;
        tick();
        for (int dut = 0; dut < NUM_DUTS; dut++) if (dom_timeout_set[dut]) rises[dut]++;
      end
    end
    ticks(GAP_CLOCKS);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (rises[dut] != 2) begin
        report_error($sformatf(
                     "two dominant runs %0d apart, D %0d: %0d timeout strobes",
                     gap,
                     timeouts[dut],
                     rises[dut]
                     ));
      end
    end
    cases++;
  endtask

  // Reset in a dominant run past the timeout: everything clears and the run restarts
  task automatic case_reset_in_timeout();
    int clocks_to_rise;
    rx_level = DOMINANT;
    ticks(LONG_RUN_FACTOR * TIMEOUT_SMALL);
    apply_reset(1);
    rx_level = DOMINANT;
    if ((dom_timeout !== '0) || (hs_enable !== '0) || (bus_idle !== '0)) begin
      report_error($sformatf(
                   "reset in a timeout: levels after reset: timeout %b hs %b idle %b",
                   dom_timeout,
                   hs_enable,
                   bus_idle
                   ));
    end
    clocks_to_rise = 0;
    while ((dom_timeout[0] !== 1'b1) && (clocks_to_rise < LONG_RUN_FACTOR * TIMEOUT_SMALL)) begin
      tick();
      clocks_to_rise++;
    end
    if (clocks_to_rise != TIMEOUT_SMALL + 1) begin
      report_error($sformatf(
                   "reset in a timeout: rose %0d clocks after reset, expected %0d",
                   clocks_to_rise,
                   TIMEOUT_SMALL + 1
                   ));
    end
    rx_level = RECESSIVE;
    ticks(GAP_CLOCKS);
    cases++;
  endtask

  // Reset while hard sync is enabled: the count restarts from zero
  task automatic case_reset_in_idle();
    string name;
    name = "reset in bus idle";
    for (int bit_index = 0; bit_index < IDLE_RUN_BITS; bit_index++) begin
      sample_bit(name, RECESSIVE, BIT_CLOCKS, bit_index, 1'b0);
    end
    expect_count(name, BUS_IDLE_BITS);
    apply_reset(1);
    expect_count(name, 0);
    for (int bit_index = 0; bit_index < HS_ENABLE_BITS; bit_index++) begin
      sample_bit(name, RECESSIVE, BIT_CLOCKS, bit_index, 1'b0);
    end
    expect_count(name, HS_ENABLE_BITS);
    cases++;
  endtask

  // Random runs of the bus level with sample clocks at random spacing, resets in operation
  task automatic random_stream(int runs);
    int bit_left;
    bit_left = BIT_CLOCKS;
    for (int run = 0; run < runs; run++) begin
      int choice;
      int length;
      choice = $urandom_range(9);
      if (rx_level == DOMINANT) begin
        if (choice < 4) length = $urandom_range(MAX_SHORT_RUN, 1);
        else if (choice < 8) length = $urandom_range(TIMEOUT_SMALL + 2, TIMEOUT_LEAST - 1);
        else length = $urandom_range(LONG_RUN_FACTOR * TIMEOUT_SMALL, 1);
      end else begin
        if (choice < 5) length = $urandom_range(MAX_SHORT_RUN, 1);
        else if (choice < 8) length = $urandom_range(MAX_BIT_CLOCKS * BUS_IDLE_BITS, 1);
        else length = $urandom_range(2 * MAX_BIT_CLOCKS * IDLE_RUN_BITS, 1);
      end
      for (int clock = 0; clock < length; clock++) begin
        if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
          apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
          cases++;
        end
        bit_left--;
        sample_now = (bit_left == 0);
        if (bit_left == 0) bit_left = $urandom_range(MAX_BIT_CLOCKS, 1);
        tick();
      end
      rx_level = ~rx_level;
      cases++;
    end
    sample_now = 1'b0;
    rx_level   = RECESSIVE;
  endtask

  // Recessive sample values while the filtered level is dominant: the count rises and the
  // levels reach both thresholds while the dominant timeout runs on the level; then a dominant
  // sample value with the level recessive clears the count and ends nothing else.
  task automatic case_split_count(int samples, int spacing);
    string name;
    int done;
    int dominant_clocks;
    int rises[NUM_DUTS];
    name =
        $sformatf("%0d recessive sample values on a dominant level, every %0d", samples, spacing);
    foreach (rises[dut]) rises[dut] = 0;
    split_value = 1'b1;
    sample_value_drive = DOMINANT;
    sample_now = 1'b1;
    tick();
    sample_now = 1'b0;
    expect_count(name, 0);
    rx_level = DOMINANT;
    done = 0;
    dominant_clocks = 0;
    for (int bit_index = 0; bit_index < samples; bit_index++) begin
      for (int clock = 0; clock < spacing; clock++) begin
        sample_now = (clock == spacing - 1);
        // Off the sample clock the value is meaningless: drive the opposite level
        sample_value_drive = sample_now ? RECESSIVE : DOMINANT;
        tick();
        dominant_clocks++;
        for (int dut = 0; dut < NUM_DUTS; dut++) if (dom_timeout_set[dut]) rises[dut]++;
        if (clock < spacing - 1) expect_count(name, done);
      end
      done++;
      expect_count(name, done);
    end
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if ((dominant_clocks > int'(timeouts[dut])) != (rises[dut] == 1) || (rises[dut] > 1)) begin
        report_error($sformatf(
                     "%s, D %0d: %0d timeout strobes in %0d dominant clocks",
                     name,
                     timeouts[dut],
                     rises[dut],
                     dominant_clocks
                     ));
      end
      if ((dominant_clocks > int'(timeouts[dut])) && (dom_timeout[dut] !== 1'b1)) begin
        report_error($sformatf(
                     "%s, D %0d: timeout level low on a dominant level", name, timeouts[dut]));
      end
    end
    // A dominant sample value on a recessive level clears the count
    rx_level = RECESSIVE;
    sample_now = 1'b1;
    sample_value_drive = DOMINANT;
    tick();
    sample_now = 1'b0;
    expect_count(name, 0);
    if (dom_timeout !== '0) begin
      report_error($sformatf("%s: timeout level %b after a recessive level", name, dom_timeout));
    end
    ticks(GAP_CLOCKS);
    split_value = 1'b0;
    cases++;
  endtask

  // A dominant sample value in the middle of a recessive level (an idle bus with two
  // disturbed samples of three): the count restarts, the timeout stays low
  task automatic case_split_dominant_sample();
    string name;
    name = "dominant sample value on a recessive level";
    split_value = 1'b1;
    rx_level = RECESSIVE;
    for (int bit_index = 0; bit_index < IDLE_RUN_BITS; bit_index++) begin
      for (int clock = 0; clock < BIT_CLOCKS; clock++) begin
        sample_now = (clock == BIT_CLOCKS - 1);
        sample_value_drive = RECESSIVE;
        if (sample_now && (bit_index == HS_ENABLE_BITS + 1)) sample_value_drive = DOMINANT;
        tick();
      end
    end
    sample_now = 1'b0;
    expect_count(name, IDLE_RUN_BITS - HS_ENABLE_BITS - 2);
    if (dom_timeout !== '0) report_error($sformatf("%s: timeout level %b", name, dom_timeout));
    split_value = 1'b0;
    cases++;
  endtask

  // Random level runs as in random_stream, with the sample value drawn apart from the level
  task automatic split_stream(int runs);
    int bit_left;
    split_value = 1'b1;
    bit_left = BIT_CLOCKS;
    for (int run = 0; run < runs; run++) begin
      int length;
      if ($urandom_range(1) == 0) length = $urandom_range(MAX_SHORT_RUN, 1);
      else length = $urandom_range(LONG_RUN_FACTOR * TIMEOUT_SMALL, 1);
      for (int clock = 0; clock < length; clock++) begin
        if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
          apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
          cases++;
        end
        bit_left--;
        sample_now = (bit_left == 0);
        if (bit_left == 0) bit_left = $urandom_range(MAX_BIT_CLOCKS, 1);
        // Mostly recessive sample values so that the thresholds are reached
        sample_value_drive = ($urandom_range(PER_MILLE - 1) < SPLIT_FLIP_PER_MILLE) ? DOMINANT :
            RECESSIVE;
        tick();
      end
      rx_level = ~rx_level;
      cases++;
    end
    sample_now = 1'b0;
    rx_level = RECESSIVE;
    split_value = 1'b0;
  endtask

  initial begin
    rst_n = 1'b1;
    split_value = 1'b0;
    sample_value_drive = RECESSIVE;
    sample_now = 1'b0;
    rx_level = RECESSIVE;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    timeouts[0] = TIMEOUT_SMALL;
    timeouts[1] = TIMEOUT_LEAST;
    models[0]   = new(TIMEOUT_SMALL);
    models[1]   = new(TIMEOUT_LEAST);
    $display("tb_bus_mon: seed %0d, D %0d and %0d", seed, TIMEOUT_SMALL, TIMEOUT_LEAST);

    // Random initial state: random inputs, then the reset values
    for (int clock = 0; clock < START_CLOCKS; clock++) begin
      sample_now = 1'($urandom_range(1));
      rx_level = 1'($urandom_range(1));
      split_value = 1'($urandom_range(1));
      sample_value_drive = 1'($urandom_range(1));
      tick();
    end
    split_value = 1'b0;
    apply_reset(RESET_CLOCKS);
    rx_level = RECESSIVE;
    if ((hs_enable !== '0) || (bus_idle !== '0) || (dom_timeout !== '0) ||
        (dom_timeout_set !== '0)) begin
      report_error($sformatf(
                   "reset values: hs %b idle %b timeout %b set %b",
                   hs_enable,
                   bus_idle,
                   dom_timeout,
                   dom_timeout_set
                   ));
    end
    cases++;
    assertions_on = 1'b1;

    // Recessive sample counts around both thresholds and saturation
    case_recessive_run(HS_ENABLE_BITS - 1, BIT_CLOCKS, 1'b0);
    case_recessive_run(HS_ENABLE_BITS, BIT_CLOCKS, 1'b0);
    case_recessive_run(BUS_IDLE_BITS, BIT_CLOCKS, 1'b0);
    case_recessive_run(BUS_IDLE_BITS + 1, BIT_CLOCKS, 1'b0);
    case_recessive_run(SATURATION_SAMPLES, BIT_CLOCKS, 1'b0);
    case_recessive_run(BUS_IDLE_BITS, 1, 1'b0);
    case_recessive_run(BUS_IDLE_BITS, 2, 1'b1);
    case_recessive_run(BUS_IDLE_BITS + 1, BIT_CLOCKS, 1'b1);
    for (int count = 0; count <= BUS_IDLE_BITS + 2; count++) begin
      case_recessive_run(count, $urandom_range(MAX_BIT_CLOCKS, 1), 1'($urandom_range(1)));
    end

    // Dominant runs around both timeouts
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      int limit;
      limit = int'(timeouts[dut]);
      for (int length = limit - 2; length <= limit + 2; length++) case_dominant_run(length);
    end
    case_dominant_run(1);
    case_dominant_run(LONG_RUN_FACTOR * TIMEOUT_SMALL);
    case_dominant_gap(1);
    case_dominant_gap(2);
    case_reset_in_timeout();
    case_reset_in_idle();

    random_stream(RANDOM_RUNS);
    ticks(GAP_CLOCKS);

    // Sample value and filtered level driven apart
    case_split_count(BUS_IDLE_BITS + 2, BIT_CLOCKS);
    case_split_count(HS_ENABLE_BITS, 1);
    case_split_count(BUS_IDLE_BITS, 3);
    case_split_dominant_sample();
    split_stream(SPLIT_RUNS);
    ticks(GAP_CLOCKS);

    $display("tb_bus_mon: %0d clock compares", checks);
    $display("RESULT tb_bus_mon cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_bus_mon: %0d errors", errors);
  end

  // Values of the previous clock, for the assertions
  logic rst_n_before;
  logic [NUM_DUTS-1:0] dom_timeout_before;

  always @(posedge clk) begin
    rst_n_before <= rst_n;
    dom_timeout_before <= dom_timeout;
  end

  // Independent of the models: idle implies hard sync enabled, the strobe is the rise of the
  // timeout level, a recessive clock ends the timeout, reset clears everything.
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_checks
    a_idle_implies_hs :
    assert property (@(posedge clk) disable iff (!assertions_on) bus_idle[dut] |-> hs_enable[dut])
    else report_error("assertion: o_bus_idle without o_hs_enable");

    a_set_is_rise :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     dom_timeout_set[dut] == (dom_timeout[dut] && !dom_timeout_before[dut]))
    else report_error("assertion: o_dom_timeout_set is not the rise of o_dom_timeout");

    a_recessive_ends_timeout :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     (rx_level == RECESSIVE) |=> !dom_timeout[dut])
    else report_error("assertion: o_dom_timeout high in the clock after a recessive clock");

    a_dominant_sample_clears :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     sample_now && (sample_value == DOMINANT) |=> !hs_enable[dut] && !bus_idle[dut])
    else report_error("assertion: a dominant sample did not clear the recessive count");

    a_reset_values :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     !rst_n_before |-> !hs_enable[dut] && !bus_idle[dut] && !dom_timeout[dut]
                     && !dom_timeout_set[dut])
    else report_error("assertion: outputs not cleared after a reset clock");
  end

endmodule
