// Unit test of olive_sync_tx_ctrl: transmit-bit latch, bit-error compare, transmit dominant
// timeout with its release, operating modes, fail-silent hold and loop-delay measurement,
// against a reference model, for two small timeouts.
module tb_tx_ctrl;
  import olive_sync_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG_CLOCKS = 8000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int NUM_DUTS = 2;
  localparam int TIMEOUT_SMALL = 20;
  localparam int TIMEOUT_LEAST = DOM_TIMEOUT_MIN;
  localparam int START_CLOCKS = 30;
  localparam int RESET_CLOCKS = 2;
  localparam int HOLD_CLOCKS = 7;
  localparam int GAP_CLOCKS = 3;
  localparam int SAMPLE_OFFSET = 3;
  localparam int CHECK_CLOCKS = 6;
  localparam int NORMAL_DRIVE_OFFSET = 3;
  localparam int NORMAL_DRIVE_LENGTH = 3;
  localparam int BIT_MIN_CLOCKS = 3;
  localparam int BIT_MAX_CLOCKS = 12;
  localparam int MAX_SAME_BITS = 8;
  localparam int MAX_LOOP_DELAY = 3;
  localparam int NOISE_PER_MILLE = 40;
  localparam int RESET_PER_MILLE = 3;
  localparam int FREE_STROBE_PER_MILLE = 250;
  localparam int PER_MILLE = 1000;
  localparam int MAX_RESET_CLOCKS = 3;
  localparam int RANDOM_BITS = 15000;
  localparam int FREE_CLOCKS = 40000;
  localparam int MODE_POINTS = 4;
  localparam int SWITCH_CLOCKS = 3;
  localparam int MODE_SPACING_STEP = 4;
  localparam int FAIL_SILENT_CLOCKS = 6;
  localparam int FAIL_SILENT_RISE_MAX = 5;
  localparam int LOOP_COUNT_MAX = 65535;
  localparam int LOOP_EXHAUSTIVE_LATENCY = 16;
  localparam int LOOP_OVER_THRESHOLD = 3;
  localparam int LOOP_FAR_COUNT = 400;
  localparam int SATURATION_EXTRA_CLOCKS = 5000;
  localparam int FRAME_BITS = 20000;
  localparam int FRAME_RETIME_BITS = 200;
  localparam int FRAME_PRESCALER_MAX = 4;
  localparam int FRAME_SEG_MAX = 4;
  localparam int FRAME_REMOTE_ONE_IN = 12;
  localparam int FRAME_MODE_ONE_IN = 40;
  localparam int FRAME_RECOVER_ONE_IN = 8;
  localparam int FAIL_SILENT_PER_MILLE = 2;
  localparam int FREE_FAIL_SILENT_PER_MILLE = 10;
  localparam int FREE_SAMPLE_PER_MILLE = 60;
  localparam int FREE_FALL_PER_MILLE = 80;
  localparam int FREE_LOOP_CLOCKS = 40000;

  // Reference model. The transmit level is a flop loaded with the bit at a transmit point; the
  // run counts its consecutive dominant clocks, and in the (D + 1)-th it is loaded recessive and
  // the release starts, whatever a transmit point offers in that clock. While released a transmit
  // point keeps it recessive, and one offering a recessive bit ends the release. LISTEN_ONLY and
  // fail-silent load it recessive in every clock. The pin flop follows the transmit level in
  // NORMAL and LOOPBACK_EXTERNAL and is loaded recessive otherwise. The bit error compares the
  // transmit level and the latched enable with the sample value, except in LISTEN_ONLY.
  // Loop delay: a clock that loads the pin dominant while it is recessive arms the count (0 in
  // the first dominant clock of the pin); the first rx_fall while armed ends it and records
  // M - (P + 3) when M >= P + 3, a sample clock without rx_fall closes the window.
  class tx_ctrl_model;
    int unsigned timeout_clocks;
    int unsigned dominant_run;
    logic tx_level_r;
    logic can_tx_r;
    logic enable_r;
    logic released_r;
    logic bit_error_r;
    logic timeout_set_r;
    bit armed;
    int unsigned loop_count;
    logic loop_valid_r;
    int unsigned loop_delay_r;
    logic loop_late_r;
    bit known;

    function new(int unsigned clocks);
      timeout_clocks = clocks;
      known = 1'b0;
      clear();
    endfunction

    function void clear();
      dominant_run = 0;
      tx_level_r = RECESSIVE;
      can_tx_r = RECESSIVE;
      enable_r = 1'b0;
      released_r = 1'b0;
      bit_error_r = 1'b0;
      timeout_set_r = 1'b0;
      armed = 1'b0;
      loop_count = 0;
      loop_valid_r = 1'b0;
      loop_delay_r = 0;
      loop_late_r = 1'b0;
    endfunction

    function void step(logic rst_n, logic tx_point, logic tx_bit, logic tx_enable, logic sample_now,
                       logic sample_value, logic rx_fall, segment_e segment, int unsigned prescaler,
                       op_mode_e mode, logic fail_silent);
      logic level_nxt;
      logic pin_nxt;
      logic released_nxt;
      bit timeout_now;
      bit hold_level;
      bit hold_pin;
      int unsigned latency;
      if (!rst_n) begin
        clear();
        known = 1'b1;
        return;
      end
      if (tx_level_r == DOMINANT) dominant_run++;
      else dominant_run = 0;
      timeout_now = dominant_run > timeout_clocks;
      bit_error_r = sample_now && enable_r && (mode != MODE_LISTEN_ONLY)
          && (tx_level_r != sample_value);
      level_nxt = tx_level_r;
      released_nxt = released_r;
      if (tx_point) begin
        enable_r = tx_enable;
        if (released_r) begin
          level_nxt = RECESSIVE;
          if (tx_bit == RECESSIVE) released_nxt = 1'b0;
        end else begin
          level_nxt = tx_bit;
        end
      end
      if (timeout_now) begin
        level_nxt = RECESSIVE;
        released_nxt = 1'b1;
      end
      hold_level = (mode == MODE_LISTEN_ONLY) || fail_silent;
      hold_pin   = hold_level || (mode == MODE_LOOPBACK_INTERNAL);
      if (hold_level) level_nxt = RECESSIVE;
      pin_nxt = hold_pin ? RECESSIVE : level_nxt;

      // Loop-delay window: the end of a running measurement first, then a new start
      latency = prescaler + LOOP_DELAY_FIXED_CLKS;
      loop_valid_r = 1'b0;
      loop_late_r = 1'b0;
      if (armed) begin
        if (rx_fall) begin
          armed = 1'b0;
          if (loop_count >= latency) begin
            loop_valid_r = 1'b1;
            loop_delay_r = loop_count - latency;
            loop_late_r  = (segment == SEG_PHASE1) || (segment == SEG_PHASE2);
          end
        end else if (sample_now) begin
          armed = 1'b0;
        end else if (loop_count < LOOP_COUNT_MAX) begin
          loop_count++;
        end
      end
      if ((can_tx_r == RECESSIVE) && (pin_nxt == DOMINANT)) begin
        armed = 1'b1;
        loop_count = 0;
      end

      timeout_set_r = timeout_now;
      tx_level_r = level_nxt;
      can_tx_r = pin_nxt;
      released_r = released_nxt;
    endfunction
  endclass
  logic clk;
  logic rst_n;
  logic tx_point;
  logic tx_bit;
  logic tx_enable;
  logic sample_now;
  logic sample_value;
  logic rx_fall;
  segment_e segment;
  logic [FIELD_W-1:0] prescaler;
  op_mode_e mode;
  logic fail_silent;
  logic [NUM_DUTS-1:0] can_tx;
  logic [NUM_DUTS-1:0] tx_level;
  logic [NUM_DUTS-1:0] bit_error;
  logic [NUM_DUTS-1:0] tx_timeout_set;
  logic [NUM_DUTS-1:0] tx_released;
  logic [NUM_DUTS-1:0] loop_valid;
  logic [LOOP_DELAY_W-1:0] loop_delay_value[NUM_DUTS];
  logic [NUM_DUTS-1:0] loop_late;

  tx_ctrl_model models[NUM_DUTS];
  int unsigned timeouts[NUM_DUTS];
  int unsigned dominant_seen[NUM_DUTS];
  int unsigned level_dominant_seen[NUM_DUTS];
  int unsigned cases = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned clock_count = 0;
  int unsigned tick_count = 0;
  int unsigned loop_records = 0;
  int unsigned loop_late_records = 0;
  int unsigned loop_directed = 0;
  int unsigned mode_changes = 0;
  int unsigned fail_silent_rises = 0;
  bit assertions_on = 1'b0;
  int seed;

  // Outputs of the latest directed case; index 0 is the clock of its first transmit point
  logic can_tx_trace[NUM_DUTS][$];
  logic level_trace[NUM_DUTS][$];
  logic released_trace[NUM_DUTS][$];
  logic set_trace[NUM_DUTS][$];
  logic error_trace[NUM_DUTS][$];
  logic loop_valid_trace[NUM_DUTS][$];
  int unsigned loop_delay_trace[NUM_DUTS][$];
  logic loop_late_trace[NUM_DUTS][$];

  olive_sync_tx_ctrl #(
      .DOM_TIMEOUT_CLKS(TIMEOUT_SMALL)
  ) u_dut_small (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tx_point      (tx_point),
      .i_tx_bit        (tx_bit),
      .i_tx_enable     (tx_enable),
      .i_sample_now    (sample_now),
      .i_sample_value  (sample_value),
      .i_rx_fall       (rx_fall),
      .i_segment       (segment),
      .i_prescaler     (prescaler),
      .i_mode          (mode),
      .i_fail_silent   (fail_silent),
      .o_can_tx        (can_tx[0]),
      .o_tx_level      (tx_level[0]),
      .o_bit_error     (bit_error[0]),
      .o_tx_timeout_set(tx_timeout_set[0]),
      .o_tx_released   (tx_released[0]),
      .o_loop_valid    (loop_valid[0]),
      .o_loop_delay    (loop_delay_value[0]),
      .o_loop_late     (loop_late[0])
  );

  olive_sync_tx_ctrl #(
      .DOM_TIMEOUT_CLKS(TIMEOUT_LEAST)
  ) u_dut_least (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tx_point      (tx_point),
      .i_tx_bit        (tx_bit),
      .i_tx_enable     (tx_enable),
      .i_sample_now    (sample_now),
      .i_sample_value  (sample_value),
      .i_rx_fall       (rx_fall),
      .i_segment       (segment),
      .i_prescaler     (prescaler),
      .i_mode          (mode),
      .i_fail_silent   (fail_silent),
      .o_can_tx        (can_tx[1]),
      .o_tx_level      (tx_level[1]),
      .o_bit_error     (bit_error[1]),
      .o_tx_timeout_set(tx_timeout_set[1]),
      .o_tx_released   (tx_released[1]),
      .o_loop_valid    (loop_valid[1]),
      .o_loop_delay    (loop_delay_value[1]),
      .o_loop_late     (loop_late[1])
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // A hang is a failure
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $fatal(1, "ERROR tb_tx_ctrl watchdog: %0d clocks without finishing", clock_count);
    end
  end

  function automatic void report_error(string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS) begin
      $display("ERROR tb_tx_ctrl clock %0d: %s", tick_count, what);
    end
  endfunction

  function automatic string mode_name(op_mode_e value);
    case (value)
      MODE_NORMAL: return "NORMAL";
      MODE_LISTEN_ONLY: return "LISTEN_ONLY";
      MODE_LOOPBACK_INTERNAL: return "LOOPBACK_INTERNAL";
      default: return "LOOPBACK_EXTERNAL";
    endcase
  endfunction

  // One clock: the rising edge in between has clocked the units with the inputs set at the
  // previous falling edge; the models step on the same inputs and every output is compared.
  // Independently of the models, o_can_tx and the transmit level are never dominant for more
  // than D + 1 clocks.
  task automatic tick();
    logic rst_n_now;
    logic tx_point_now;
    logic tx_bit_now;
    logic tx_enable_now;
    logic sample_now_now;
    logic sample_value_now;
    logic rx_fall_now;
    segment_e segment_now;
    int unsigned prescaler_now;
    op_mode_e mode_now;
    logic fail_silent_now;
    string inputs;
    logic [LOOP_DELAY_W-1:0] expected_delay;
    rst_n_now = rst_n;
    tx_point_now = tx_point;
    tx_bit_now = tx_bit;
    tx_enable_now = tx_enable;
    sample_now_now = sample_now;
    sample_value_now = sample_value;
    rx_fall_now = rx_fall;
    segment_now = segment;
    prescaler_now = int'(prescaler);
    mode_now = mode;
    fail_silent_now = fail_silent;
    inputs = $sformatf(
        {
          "inputs rst_n %b tx_point %b tx_bit %b tx_enable %b sample_now %b sample_value %b ",
          "rx_fall %b segment %0d P %0d mode %s fail_silent %b"
        },
        rst_n_now,
        tx_point_now,
        tx_bit_now,
        tx_enable_now,
        sample_now_now,
        sample_value_now,
        rx_fall_now,
        segment_now,
        prescaler_now,
        mode_name(
            mode_now
        ),
        fail_silent_now
    );
    @(negedge clk);
    tick_count++;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      models[dut].step(rst_n_now, tx_point_now, tx_bit_now, tx_enable_now, sample_now_now,
                       sample_value_now, rx_fall_now, segment_now, prescaler_now, mode_now,
                       fail_silent_now);
      if (!models[dut].known) continue;
      checks++;
      if (can_tx[dut] === DOMINANT) dominant_seen[dut]++;
      else dominant_seen[dut] = 0;
      if (tx_level[dut] === DOMINANT) level_dominant_seen[dut]++;
      else level_dominant_seen[dut] = 0;
      if (dominant_seen[dut] > timeouts[dut] + 1) begin
        report_error(
            $sformatf(
            "D %0d: o_can_tx dominant for %0d consecutive clocks", timeouts[dut], dominant_seen[dut]
            ));
      end
      if (level_dominant_seen[dut] > timeouts[dut] + 1) begin
        report_error($sformatf(
                     "D %0d: o_tx_level dominant for %0d consecutive clocks",
                     timeouts[dut],
                     level_dominant_seen[dut]
                     ));
      end
      if (can_tx[dut] !== models[dut].can_tx_r) begin
        report_error($sformatf(
                     "D %0d: o_can_tx expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].can_tx_r,
                     can_tx[dut],
                     inputs
                     ));
      end
      if (tx_level[dut] !== models[dut].tx_level_r) begin
        report_error($sformatf(
                     "D %0d: o_tx_level expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].tx_level_r,
                     tx_level[dut],
                     inputs
                     ));
      end
      if (bit_error[dut] !== models[dut].bit_error_r) begin
        report_error($sformatf(
                     "D %0d: o_bit_error expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].bit_error_r,
                     bit_error[dut],
                     inputs
                     ));
      end
      if (tx_timeout_set[dut] !== models[dut].timeout_set_r) begin
        report_error($sformatf(
                     "D %0d: o_tx_timeout_set expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].timeout_set_r,
                     tx_timeout_set[dut],
                     inputs
                     ));
      end
      if (tx_released[dut] !== models[dut].released_r) begin
        report_error($sformatf(
                     "D %0d: o_tx_released expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].released_r,
                     tx_released[dut],
                     inputs
                     ));
      end
      if (loop_valid[dut] !== models[dut].loop_valid_r) begin
        report_error($sformatf(
                     "D %0d: o_loop_valid expected %b got %b (model count %0d) after %s",
                     timeouts[dut],
                     models[dut].loop_valid_r,
                     loop_valid[dut],
                     models[dut].loop_count,
                     inputs
                     ));
      end
      // The delay is defined with its valid strobe
      expected_delay = LOOP_DELAY_W'(models[dut].loop_delay_r);
      if (models[dut].loop_valid_r && (loop_delay_value[dut] !== expected_delay)) begin
        report_error($sformatf(
                     "D %0d: o_loop_delay expected %0d got %0d after %s",
                     timeouts[dut],
                     models[dut].loop_delay_r,
                     loop_delay_value[dut],
                     inputs
                     ));
      end
      if (loop_late[dut] !== models[dut].loop_late_r) begin
        report_error($sformatf(
                     "D %0d: o_loop_late expected %b got %b after %s",
                     timeouts[dut],
                     models[dut].loop_late_r,
                     loop_late[dut],
                     inputs
                     ));
      end
      if (models[dut].loop_valid_r) loop_records++;
      if (models[dut].loop_late_r) loop_late_records++;
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  task automatic clear_traces();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      can_tx_trace[dut].delete();
      level_trace[dut].delete();
      released_trace[dut].delete();
      set_trace[dut].delete();
      error_trace[dut].delete();
      loop_valid_trace[dut].delete();
      loop_delay_trace[dut].delete();
      loop_late_trace[dut].delete();
    end
  endtask

  task automatic record();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      can_tx_trace[dut].push_back(can_tx[dut]);
      level_trace[dut].push_back(tx_level[dut]);
      released_trace[dut].push_back(tx_released[dut]);
      set_trace[dut].push_back(tx_timeout_set[dut]);
      error_trace[dut].push_back(bit_error[dut]);
      loop_valid_trace[dut].push_back(loop_valid[dut]);
      loop_delay_trace[dut].push_back(int'(loop_delay_value[dut]));
      loop_late_trace[dut].push_back(loop_late[dut]);
    end
  endtask

  // Idle inputs for the clock about to start; the configuration inputs keep their values
  task automatic quiet();
    tx_point = 1'b0;
    sample_now = 1'b0;
    sample_value = RECESSIVE;
    rx_fall = 1'b0;
  endtask
  // Ends any release and leaves the output recessive and not released
  task automatic recover();
    quiet();
    tx_point = 1'b1;
    tx_bit = RECESSIVE;
    tx_enable = 1'b0;
    tick();
    quiet();
    ticks(GAP_CLOCKS);
  endtask

  task automatic apply_reset(int clocks);
    rst_n = 1'b0;
    ticks(clocks);
    rst_n = 1'b1;
  endtask

  // A transmit point latches the bit; o_can_tx shows it from the next clock and holds it while
  // i_tx_bit and i_tx_enable toggle until the next transmit point.
  task automatic case_latch(logic driven, int hold);
    clear_traces();
    quiet();
    tx_point = 1'b1;
    tx_bit = driven;
    tx_enable = 1'($urandom_range(1));
    record();
    for (int clock = 1; clock <= hold + 1; clock++) begin
      tick();
      record();
      tx_point = (clock == hold);
      tx_bit = (clock == hold) ? RECESSIVE : ~tx_bit;
      tx_enable = ~tx_enable;
    end
    tx_point = 1'b0;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int k = 1; k <= hold; k++) begin
        if (can_tx_trace[dut][k] !== driven) begin
          report_error($sformatf(
                       "latch of %b, D %0d: o_can_tx %b in clock %0d after the point",
                       driven,
                       timeouts[dut],
                       can_tx_trace[dut][k],
                       k
                       ));
        end
      end
      if (can_tx_trace[dut][hold+1] !== RECESSIVE) begin
        report_error(
            $sformatf(
            "latch of %b, D %0d: next point's recessive bit not driven", driven, timeouts[dut]));
      end
    end
    quiet();
    ticks(GAP_CLOCKS);
    cases++;
  endtask

  // Transmit points in consecutive clocks: each one latches, o_can_tx follows one clock later
  task automatic case_consecutive_points(int count);
    logic previous;
    quiet();
    previous = RECESSIVE;
    for (int clock = 0; clock < count; clock++) begin
      tx_point = 1'b1;
      tx_bit   = 1'($urandom_range(1));
      previous = tx_bit;
      tick();
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if (can_tx[dut] !== previous) begin
          report_error($sformatf(
                       "consecutive points, D %0d: o_can_tx %b, bit of the clock before %b",
                       timeouts[dut],
                       can_tx[dut],
                       previous
                       ));
        end
      end
    end
    recover();
    cases++;
  endtask

  // Bit error for one mode x enable x driven x sampled combination: the error strobe comes only in
  // the clock after the sample clock; the other clocks see the opposite level and the opposite
  // enable. LISTEN_ONLY transmits recessive and never reports a bit error.
  task automatic case_bit_error(op_mode_e mode_value, logic enable, logic driven, logic sampled);
    logic expected;
    logic transmitted;
    mode = mode_value;
    clear_traces();
    quiet();
    tx_point = 1'b1;
    tx_bit = driven;
    tx_enable = enable;
    record();
    for (int clock = 1; clock <= SAMPLE_OFFSET + CHECK_CLOCKS; clock++) begin
      tick();
      record();
      tx_point = 1'b0;
      tx_enable = ~enable;
      tx_bit = ~driven;
      sample_now = (clock == SAMPLE_OFFSET);
      sample_value = sample_now ? sampled : ~sampled;
    end
    transmitted = (mode_value == MODE_LISTEN_ONLY) ? RECESSIVE : driven;
    expected = enable && (mode_value != MODE_LISTEN_ONLY) && (transmitted != sampled);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int k = 0; k <= SAMPLE_OFFSET + CHECK_CLOCKS; k++) begin
        logic expected_now;
        expected_now = expected && (k == SAMPLE_OFFSET + 1);
        if (error_trace[dut][k] !== expected_now) begin
          report_error($sformatf(
                       {
                         "bit error, %s, enable %b driven %b sampled %b, D %0d: ",
                         "o_bit_error %b in clock %0d"
                       },
                       mode_name(
                           mode_value
                       ),
                       enable,
                       driven,
                       sampled,
                       timeouts[dut],
                       error_trace[dut][k],
                       k
                       ));
        end
      end
    end
    recover();
    mode = MODE_NORMAL;
    cases++;
  endtask

  // Reset clears the latched enable: no bit error until a transmit point enables it again
  task automatic case_reset_clears_enable();
    quiet();
    tx_point = 1'b1;
    tx_bit = RECESSIVE;
    tx_enable = 1'b1;
    tick();
    quiet();
    apply_reset(1);
    tx_enable = 1'b1;
    sample_now = 1'b1;
    sample_value = DOMINANT;
    tick();
    quiet();
    tick();
    if (bit_error !== '0) begin
      report_error($sformatf("reset did not clear the latched enable: o_bit_error %b", bit_error));
    end
    ticks(GAP_CLOCKS);
    cases++;
  endtask

  // Transmit points offering dominant every spacing clocks from clock 0, one offering recessive
  // at end_clock, then one dominant bit driven normally. For each unit: dominant in clocks
  // 1 .. D + 1, strobe and release from D + 2, release until end_clock. The transmit level does
  // this in every mode that drives it; the pin follows it except in internal loopback.
  task automatic case_timeout(op_mode_e mode_value, int spacing, int end_clock, int offer_clock,
                              logic offered);
    int normal_start;
    int normal_end;
    int last_clock;
    normal_start = end_clock + NORMAL_DRIVE_OFFSET;
    normal_end = normal_start + NORMAL_DRIVE_LENGTH;
    last_clock = normal_end + GAP_CLOCKS;
    mode = mode_value;
    clear_traces();
    quiet();
    for (int clock = 0; clock <= last_clock; clock++) begin
      tx_point = 1'b0;
      tx_bit = 1'($urandom_range(1));
      tx_enable = 1'b0;
      if ((clock < end_clock) && (clock % spacing == 0)) begin
        tx_point = 1'b1;
        tx_bit   = DOMINANT;
      end
      if (clock == offer_clock) begin
        tx_point = 1'b1;
        tx_bit   = offered;
      end
      if ((clock == end_clock) || (clock == normal_end)) begin
        tx_point = 1'b1;
        tx_bit   = RECESSIVE;
      end
      if (clock == normal_start) begin
        tx_point = 1'b1;
        tx_bit   = DOMINANT;
      end
      record();
      tick();
    end
    quiet();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      int limit;
      int release_end;
      limit = int'(timeouts[dut]);
      // A recessive offer in a released clock ends the release there
      release_end = end_clock;
      if ((offered == RECESSIVE) && (offer_clock >= limit + 2) && (offer_clock < end_clock)) begin
        release_end = offer_clock;
      end
      for (int k = 0; k <= last_clock; k++) begin
        logic expected_tx;
        logic expected_pin;
        logic expected_released;
        logic expected_set;
        expected_tx = ((k >= 1) && (k <= limit + 1)) || ((k > normal_start) && (k <= normal_end))
            ? DOMINANT : RECESSIVE;
        expected_pin = (mode_value == MODE_LOOPBACK_INTERNAL) ? RECESSIVE : expected_tx;
        expected_released = (k >= limit + 2) && (k <= release_end);
        expected_set = (k == limit + 2);
        if ((can_tx_trace[dut][k] !== expected_pin) || (level_trace[dut][k] !== expected_tx) ||
            (released_trace[dut][k] !== expected_released) ||
            (set_trace[dut][k] !== expected_set)) begin
          report_error($sformatf(
                       {
                         "timeout, %s, points every %0d, end %0d, offer %b at %0d, D %0d: ",
                         "clock %0d: pin %b level %b released %b set %b, expected %b %b %b %b"
                       },
                       mode_name(
                           mode_value
                       ),
                       spacing,
                       end_clock,
                       offered,
                       offer_clock,
                       limit,
                       k,
                       can_tx_trace[dut][k],
                       level_trace[dut][k],
                       released_trace[dut][k],
                       set_trace[dut][k],
                       expected_pin,
                       expected_tx,
                       expected_released,
                       expected_set
                       ));
          break;
        end
      end
    end
    ticks(GAP_CLOCKS);
    mode = MODE_NORMAL;
    cases++;
  endtask

  // Exactly D dominant clocks: nothing happens
  task automatic case_exact_limit();
    int limit;
    int strobes[NUM_DUTS];
    foreach (strobes[dut]) strobes[dut] = 0;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      limit = int'(timeouts[dut]);
      quiet();
      tx_point = 1'b1;
      tx_bit   = DOMINANT;
      tick();
      quiet();
      ticks(limit - 1);
      tx_point = 1'b1;
      tx_bit   = RECESSIVE;
      for (int clock = 0; clock < GAP_CLOCKS + 2; clock++) begin
        tick();
        quiet();
        if (tx_timeout_set[dut] || tx_released[dut]) strobes[dut]++;
      end
      if (strobes[dut] != 0) begin
        report_error($sformatf("exactly D = %0d dominant clocks raised the timeout", limit));
      end
    end
    cases++;
  endtask

  // Reset while released and in a long dominant run: everything returns to the reset values
  task automatic case_reset_in_release();
    quiet();
    tx_point = 1'b1;
    tx_bit   = DOMINANT;
    tick();
    quiet();
    ticks(TIMEOUT_SMALL + GAP_CLOCKS);
    apply_reset(1);
    if ((can_tx !== '1) || (tx_released !== '0) || (tx_timeout_set !== '0)) begin
      report_error($sformatf(
                   "reset in release: o_can_tx %b o_tx_released %b set %b",
                   can_tx,
                   tx_released,
                   tx_timeout_set
                   ));
    end
    // Dominant again after reset: a full run before the next timeout
    tx_point = 1'b1;
    tx_bit   = DOMINANT;
    tick();
    quiet();
    for (int clock = 1; clock <= TIMEOUT_LEAST; clock++) begin
      if (can_tx !== '0) begin
        report_error($sformatf("dominant after reset: o_can_tx %b in clock %0d", can_tx, clock));
        break;
      end
      tick();
    end
    recover();
    cases++;
  endtask

  // Bit-like stream: a transmit point at the start of each bit, one sample clock inside it,
  // runs of equal bits long enough to reach the timeout, the bus echoing o_can_tx with a loop
  // delay and noise, the inputs changing between transmit points, resets in operation.
  task automatic random_bits(int bits);
    logic echo[$];
    int loop_delay;
    int same_left;
    logic value;
    loop_delay = $urandom_range(MAX_LOOP_DELAY);
    same_left = 0;
    value = RECESSIVE;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      int   length;
      int   sample_clock;
      logic enable;
      if (same_left == 0) begin
        value = ~value;
        same_left = $urandom_range(MAX_SAME_BITS, 1);
        loop_delay = $urandom_range(MAX_LOOP_DELAY);
        cases++;
      end
      same_left--;
      length = $urandom_range(BIT_MAX_CLOCKS, BIT_MIN_CLOCKS);
      sample_clock = $urandom_range(length - 1, 1);
      enable = ($urandom_range(3) != 0);
      for (int clock = 0; clock < length; clock++) begin
        if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
          quiet();
          apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
          cases++;
        end
        tx_point = (clock == 0);
        tx_bit = (clock == 0) ? value : 1'($urandom_range(1));
        tx_enable = (clock == 0) ? enable : 1'($urandom_range(1));
        sample_now = (clock == sample_clock);
        echo.push_back(models[0].can_tx_r);
        while (echo.size() > loop_delay + 1) void'(echo.pop_front());
        sample_value = echo[0];
        if ($urandom_range(PER_MILLE - 1) < NOISE_PER_MILLE) sample_value = ~sample_value;
        tick();
      end
      cases++;
    end
    quiet();
  endtask

  // Independent random strobes and levels in every clock, including a transmit point and a
  // sample clock together
  task automatic random_free(int clocks);
    for (int clock = 0; clock < clocks; clock++) begin
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
        quiet();
        apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
        cases++;
      end
      tx_point = ($urandom_range(PER_MILLE - 1) < FREE_STROBE_PER_MILLE);
      sample_now = ($urandom_range(PER_MILLE - 1) < FREE_STROBE_PER_MILLE);
      tx_bit = ($urandom_range(3) == 0) ? RECESSIVE : DOMINANT;
      tx_enable = 1'($urandom_range(1));
      sample_value = 1'($urandom_range(1));
      if (tx_point || sample_now) cases++;
      tick();
    end
    quiet();
  endtask


  // ---------------------------------------------------------------------------------------------
  // Operating modes, fail-silent hold and loop-delay measurement

  function automatic bit mode_drives_pin(op_mode_e mode_value);
    return (mode_value == MODE_NORMAL) || (mode_value == MODE_LOOPBACK_EXTERNAL);
  endfunction

  function automatic segment_e segment_at(int position, int p_value, int ps1_start, int sp_pos);
    if (position < p_value) return SEG_SYNC;
    if (position < ps1_start) return SEG_PROP;
    if (position <= sp_pos) return SEG_PHASE1;
    return SEG_PHASE2;
  endfunction

  // A sample clock with no echo: closes any loop-delay window, as every bit's sample point does
  task automatic close_window();
    quiet();
    sample_now = 1'b1;
    tick();
    quiet();
  endtask

  // Returns both units to NORMAL with recessive flops and no open window
  task automatic back_to_normal();
    recover();
    close_window();
    mode = MODE_NORMAL;
    fail_silent = 1'b0;
    prescaler = FIELD_W'(DEFAULT_PRESCALER);
    quiet();
    ticks(GAP_CLOCKS);
  endtask

  // Transmit points with both levels in one mode: NORMAL and LOOPBACK_EXTERNAL drive the
  // transmit level and the pin, LOOPBACK_INTERNAL the transmit level only, LISTEN_ONLY neither,
  // whatever i_tx_bit and i_tx_enable do between the points
  task automatic case_mode_levels(op_mode_e mode_value);
    // A release left by an earlier case ends at the recessive point of recover
    recover();
    mode = mode_value;
    quiet();
    tick();
    for (int point = 0; point < 2 * MODE_POINTS; point++) begin
      logic driven;
      logic expected_level;
      logic expected_pin;
      driven = ((point % 2) == 0) ? DOMINANT : RECESSIVE;
      if (point >= MODE_POINTS) driven = 1'($urandom_range(1));
      expected_level = (mode_value == MODE_LISTEN_ONLY) ? RECESSIVE : driven;
      expected_pin   = mode_drives_pin(mode_value) ? driven : RECESSIVE;
      quiet();
      tx_point = 1'b1;
      tx_bit = driven;
      tx_enable = 1'($urandom_range(1));
      tick();
      quiet();
      for (int clock = 1; clock <= HOLD_CLOCKS; clock++) begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          if ((tx_level[dut] !== expected_level) || (can_tx[dut] !== expected_pin)) begin
            report_error($sformatf(
                         {
                           "%s, bit %b, D %0d, clock %0d after the point: level %b pin %b, ",
                           "expected %b %b"
                         },
                         mode_name(
                             mode_value
                         ),
                         driven,
                         timeouts[dut],
                         clock,
                         tx_level[dut],
                         can_tx[dut],
                         expected_level,
                         expected_pin
                         ));
          end
        end
        tx_bit = 1'($urandom_range(1));
        tx_enable = 1'($urandom_range(1));
        tick();
      end
      cases++;
    end
    back_to_normal();
  endtask

  // A mode change at a bit boundary while a dominant bit is on the pin: the hold loads both flops
  // (or the pin alone) recessive in the clock the new mode arrives, so they read recessive from
  // the next clock; back in NORMAL the next transmit point drives again.
  task automatic case_mode_switch(op_mode_e to_mode);
    logic expected_level;
    logic expected_pin;
    recover();
    quiet();
    mode = MODE_NORMAL;
    tx_point = 1'b1;
    tx_bit = DOMINANT;
    tick();
    quiet();
    ticks(SWITCH_CLOCKS);
    mode = to_mode;
    // The clock in which the new mode arrives still shows the dominant bit
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if ((tx_level[dut] !== DOMINANT) || (can_tx[dut] !== DOMINANT)) begin
        report_error($sformatf(
                     "switch to %s, D %0d: level %b pin %b in the clock of the change",
                     mode_name(
                         to_mode
                     ),
                     timeouts[dut],
                     tx_level[dut],
                     can_tx[dut]
                     ));
      end
    end
    expected_level = (to_mode == MODE_LISTEN_ONLY) ? RECESSIVE : DOMINANT;
    expected_pin   = mode_drives_pin(to_mode) ? DOMINANT : RECESSIVE;
    for (int clock = 1; clock <= SWITCH_CLOCKS; clock++) begin
      tick();
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if ((tx_level[dut] !== expected_level) || (can_tx[dut] !== expected_pin)) begin
          report_error($sformatf(
                       "switch to %s, D %0d, clock %0d after the change: level %b pin %b",
                       mode_name(
                           to_mode
                       ),
                       timeouts[dut],
                       clock,
                       tx_level[dut],
                       can_tx[dut]
                       ));
        end
      end
    end
    // Back to NORMAL at a bit boundary with the level recessive, then a dominant bit
    recover();
    close_window();
    mode = MODE_NORMAL;
    tick();
    tx_point = 1'b1;
    tx_bit   = DOMINANT;
    tick();
    quiet();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if ((tx_level[dut] !== DOMINANT) || (can_tx[dut] !== DOMINANT)) begin
        report_error($sformatf(
                     "back from %s, D %0d: level %b pin %b after a dominant transmit point",
                     mode_name(
                         to_mode
                     ),
                     timeouts[dut],
                     tx_level[dut],
                     can_tx[dut]
                     ));
      end
    end
    mode_changes++;
    back_to_normal();
    cases++;
  endtask

  // LISTEN_ONLY: dominant bits offered for three timeouts never drive, never time out
  task automatic case_listen_no_timeout();
    mode = MODE_LISTEN_ONLY;
    quiet();
    tick();
    for (int clock = 0; clock < 3 * TIMEOUT_SMALL; clock++) begin
      quiet();
      tx_point = ((clock % 4) == 0);
      tx_bit = DOMINANT;
      tx_enable = 1'b1;
      tick();
      if ((tx_level !== '1) || (can_tx !== '1) || (tx_released !== '0) || (tx_timeout_set !== '0))
          begin
        report_error($sformatf(
                     "LISTEN_ONLY: level %b pin %b released %b set %b",
                     tx_level,
                     can_tx,
                     tx_released,
                     tx_timeout_set
                     ));
        break;
      end
    end
    back_to_normal();
    cases++;
  endtask

  // Fail-silent: a dominant bit from clock 0; i_fail_silent high from rise_clock; both flops
  // recessive from rise_clock + 1 (the pin stays recessive in internal loopback), dominant
  // transmit points change nothing while it is high; it falls at a bit boundary and the next
  // transmit point drives again from the clock after it.
  task automatic case_fail_silent(op_mode_e mode_value, int rise_clock);
    int fall_clock;
    int point_clock;
    int last_clock;
    fall_clock = rise_clock + FAIL_SILENT_CLOCKS;
    point_clock = fall_clock + 1;
    last_clock = point_clock + HOLD_CLOCKS;
    mode = mode_value;
    clear_traces();
    quiet();
    for (int clock = 0; clock <= last_clock; clock++) begin
      quiet();
      tx_enable = 1'b0;
      if ((clock == 0) || (clock == rise_clock + 2) || (clock == point_clock)) begin
        tx_point = 1'b1;
        tx_bit   = DOMINANT;
      end
      if (clock == rise_clock) begin
        fail_silent = 1'b1;
        fail_silent_rises++;
      end
      if (clock == fall_clock) fail_silent = 1'b0;
      record();
      tick();
    end
    record();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int k = 0; k <= last_clock + 1; k++) begin
        logic expected_level;
        logic expected_pin;
        expected_level = (((k >= 1) && (k <= rise_clock)) || (k > point_clock)) ? DOMINANT :
            RECESSIVE;
        expected_pin = (mode_value == MODE_LOOPBACK_INTERNAL) ? RECESSIVE : expected_level;
        if ((level_trace[dut][k] !== expected_level) || (can_tx_trace[dut][k] !== expected_pin))
            begin
          report_error($sformatf(
                       {
                         "fail-silent in %s from clock %0d, D %0d, clock %0d: level %b pin %b, ",
                         "expected %b %b"
                       },
                       mode_name(
                           mode_value
                       ),
                       rise_clock,
                       timeouts[dut],
                       k,
                       level_trace[dut][k],
                       can_tx_trace[dut][k],
                       expected_level,
                       expected_pin
                       ));
          break;
        end
      end
    end
    back_to_normal();
    cases++;
  endtask

  // One loop-delay measurement: a dominant transmit point in clock 0 puts the pin dominant from
  // clock 1 (count 0); rx_fall in clock 1 + count with the given segment, with a sample clock in
  // the same clock when asked. A record M - (P + 3) comes in the next clock when M >= P + 3 and
  // the mode drives the pin; nothing otherwise.
  task automatic case_loop(op_mode_e mode_value, logic silent, int p_value, int count,
                           segment_e seg, bit sample_with_fall);
    int fall_clock;
    int latency;
    bit measurable;
    mode = mode_value;
    fail_silent = silent;
    prescaler = FIELD_W'(p_value);
    latency = p_value + LOOP_DELAY_FIXED_CLKS;
    fall_clock = 1 + count;
    measurable = mode_drives_pin(mode_value) && !silent && (count >= latency);
    quiet();
    tick();
    clear_traces();
    for (int clock = 0; clock <= fall_clock + 2; clock++) begin
      quiet();
      segment = segment_e'($urandom_range(3));
      if (clock == 0) begin
        tx_point = 1'b1;
        tx_bit = DOMINANT;
        tx_enable = 1'b0;
      end
      if (clock == fall_clock) begin
        rx_fall = 1'b1;
        segment = seg;
        sample_now = sample_with_fall;
      end
      record();
      tick();
    end
    record();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int k = 0; k <= fall_clock + 3; k++) begin
        logic expected_valid;
        logic expected_late;
        expected_valid = measurable && (k == fall_clock + 1);
        expected_late  = expected_valid && ((seg == SEG_PHASE1) || (seg == SEG_PHASE2));
        if ((loop_valid_trace[dut][k] !== expected_valid) ||
            (loop_late_trace[dut][k] !== expected_late) ||
            (expected_valid && (loop_delay_trace[dut][k] != count - latency))) begin
          report_error($sformatf(
                       {
                         "loop delay, %s%s, P %0d, M %0d, segment %0d, sample %b, D %0d, ",
                         "clock %0d: valid %b delay %0d late %b, expected %b %0d %b"
                       },
                       mode_name(
                           mode_value
                       ),
                       silent ? " fail-silent" : "",
                       p_value,
                       count,
                       seg,
                       sample_with_fall,
                       timeouts[dut],
                       k,
                       loop_valid_trace[dut][k],
                       loop_delay_trace[dut][k],
                       loop_late_trace[dut][k],
                       expected_valid,
                       count - latency,
                       expected_late
                       ));
          break;
        end
      end
    end
    loop_directed++;
    back_to_normal();
    cases++;
  endtask

  // Events inside one window, at clock offsets from the dominant transmit point in clock 0:
  // sample clocks and rx_fall strobes at the listed clocks, a one-clock reset at reset_clock
  // (negative: none); every expected record is a (clock of o_loop_valid, delay) pair.
  task automatic case_loop_events(string name, int p_value, int samples[$], int falls[$],
                                  int reset_clock, int expected_clocks[$], int expected_delays[$],
                                  int last_clock);
    prescaler = FIELD_W'(p_value);
    quiet();
    tick();
    clear_traces();
    for (int clock = 0; clock <= last_clock; clock++) begin
      quiet();
      rst_n   = (clock != reset_clock);
      segment = SEG_PROP;
      if (clock == 0) begin
        tx_point = 1'b1;
        tx_bit = DOMINANT;
        tx_enable = 1'b0;
      end
      foreach (samples[i]) if (samples[i] == clock) sample_now = 1'b1;
      foreach (falls[i]) if (falls[i] == clock) rx_fall = 1'b1;
      record();
      tick();
    end
    rst_n = 1'b1;
    record();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int k = 0; k <= last_clock + 1; k++) begin
        logic expected_valid;
        int   expected_delay;
        expected_valid = 1'b0;
        expected_delay = 0;
        foreach (expected_clocks[i]) begin
          if (expected_clocks[i] == k) begin
            expected_valid = 1'b1;
            expected_delay = expected_delays[i];
          end
        end
        if ((loop_valid_trace[dut][k] !== expected_valid) ||
            (expected_valid && (loop_delay_trace[dut][k] != expected_delay))) begin
          report_error($sformatf(
                       {
                         "loop delay, %s, P %0d, D %0d, clock %0d: valid %b delay %0d, ",
                         "expected %b %0d"
                       },
                       name,
                       p_value,
                       timeouts[dut],
                       k,
                       loop_valid_trace[dut][k],
                       loop_delay_trace[dut][k],
                       expected_valid,
                       expected_delay
                       ));
          break;
        end
      end
    end
    loop_directed++;
    back_to_normal();
    cases++;
  endtask

  // The count saturates at 0xFFFF: an echo long after the start records 0xFFFF - (P + 3)
  task automatic case_loop_saturation(int p_value, int extra_clocks);
    int fall_clock;
    prescaler  = FIELD_W'(p_value);
    fall_clock = 1 + LOOP_COUNT_MAX + extra_clocks;
    quiet();
    tick();
    tx_point = 1'b1;
    tx_bit   = DOMINANT;
    tick();
    quiet();
    // The pin is released by the dominant timeout long before; the window stays open
    ticks(fall_clock - 1);
    rx_fall = 1'b1;
    tick();
    quiet();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if ((loop_valid[dut] !== 1'b1) ||
          (int'(loop_delay_value[dut]) != LOOP_COUNT_MAX - p_value - LOOP_DELAY_FIXED_CLKS)) begin
        report_error($sformatf(
                     {
                       "loop delay saturation, P %0d, M %0d, D %0d: valid %b delay %0d, ",
                       "expected 1 %0d"
                     },
                     p_value,
                     fall_clock - 1,
                     timeouts[dut],
                     loop_valid[dut],
                     loop_delay_value[dut],
                     LOOP_COUNT_MAX - p_value - LOOP_DELAY_FIXED_CLKS
                     ));
      end
    end
    loop_directed++;
    tick();
    back_to_normal();
    cases++;
  endtask

  // Loop-delay counts to try for a prescaler: all of 0 .. P + 6 when short, else the ends and the
  // threshold
  function automatic void loop_counts(int p_value, ref int counts[$]);
    int latency;
    latency = p_value + LOOP_DELAY_FIXED_CLKS;
    counts.delete();
    if (latency <= LOOP_EXHAUSTIVE_LATENCY) begin
      for (int count = 0; count <= latency + LOOP_OVER_THRESHOLD; count++) counts.push_back(count);
    end else begin
      counts = '{0, 1, latency / 2, latency - 2, latency - 1, latency, latency + 1, latency + 2};
      counts.push_back(latency + LOOP_OVER_THRESHOLD);
      counts.push_back($urandom_range(latency + LOOP_FAR_COUNT, latency));
    end
  endfunction

  task automatic loop_directed_cases();
    int prescalers[$];
    int counts[$];
    int p_value;
    int latency;
    segment_e seg;
    op_mode_e measuring[2];
    measuring  = '{MODE_NORMAL, MODE_LOOPBACK_EXTERNAL};
    prescalers = '{1, 2, DEFAULT_PRESCALER, PRESCALER_MAX};
    // M from 0 over the threshold, both measuring modes, every segment
    foreach (prescalers[i]) begin
      loop_counts(prescalers[i], counts);
      foreach (measuring[m]) begin
        foreach (counts[j]) begin
          seg = segment_e'((i + j + m) % 4);
          case_loop(measuring[m], 1'b0, prescalers[i], counts[j], seg, 1'b0);
        end
      end
    end
    // Late flag by segment, at and above the threshold
    for (int seg_index = 0; seg_index < 4; seg_index++) begin
      foreach (prescalers[i]) begin
        latency = prescalers[i] + LOOP_DELAY_FIXED_CLKS;
        case_loop(MODE_NORMAL, 1'b0, prescalers[i], latency, segment_e'(seg_index), 1'b0);
        case_loop(MODE_LOOPBACK_EXTERNAL, 1'b0, prescalers[i], latency + 2, segment_e'(seg_index),
                  1'b0);
      end
    end
    // rx_fall and the sample clock in one clock: the echo ends the window with a record
    foreach (prescalers[i]) begin
      latency = prescalers[i] + LOOP_DELAY_FIXED_CLKS;
      case_loop(MODE_NORMAL, 1'b0, prescalers[i], latency, SEG_PHASE1, 1'b1);
      case_loop(MODE_NORMAL, 1'b0, prescalers[i], latency - 1, SEG_PROP, 1'b1);
      case_loop(MODE_NORMAL, 1'b0, prescalers[i], latency + 3, SEG_PROP, 1'b1);
    end
    // Nothing measured where the pin is not driven
    foreach (prescalers[i]) begin
      latency = prescalers[i] + LOOP_DELAY_FIXED_CLKS;
      case_loop(MODE_LISTEN_ONLY, 1'b0, prescalers[i], latency + 1, SEG_PROP, 1'b0);
      case_loop(MODE_LOOPBACK_INTERNAL, 1'b0, prescalers[i], latency + 1, SEG_PROP, 1'b0);
      case_loop(MODE_NORMAL, 1'b1, prescalers[i], latency + 1, SEG_PROP, 1'b0);
      case_loop(MODE_LOOPBACK_EXTERNAL, 1'b1, prescalers[i], latency, SEG_PHASE2, 1'b0);
    end
    // Window rules, with P = 5 (threshold 8) and P = 1 (threshold 4)
    foreach (prescalers[i]) begin
      if (prescalers[i] == PRESCALER_MAX) continue;
      p_value = prescalers[i];
      latency = p_value + LOOP_DELAY_FIXED_CLKS;
      // A sample clock before the echo closes the window
      case_loop_events("sample clock closes the window", p_value, '{1 + latency}, '{2 + latency},
                       -1, '{}, '{}, latency + 4);
      case_loop_events("sample clock in the first dominant clock", p_value, '{1},
                       '{1 + latency + 1}, -1, '{}, '{}, latency + 4);
      // A sample clock in the start clock comes before the window opens
      case_loop_events("sample clock in the start clock", p_value, '{0}, '{1 + latency}, -1,
                       '{2 + latency}, '{0}, latency + 4);
      // An early edge disarms; the later echo is not recorded
      case_loop_events("edge below the threshold disarms", p_value, '{}, '{latency, latency + 3},
                       -1, '{}, '{}, latency + 6);
      // Only the first edge ends the window
      case_loop_events("second edge after a record", p_value, '{},
                       '{1 + latency + 1, 1 + latency + 3}, -1, '{2 + latency + 1}, '{1},
                       latency + 6);
      // Reset in the middle of a measurement: the echo after it is not recorded
      case_loop_events("reset in a measurement", p_value, '{}, '{1 + latency + 2}, latency, '{},
                       '{}, latency + 5);
      case_loop_events("reset in the echo clock", p_value, '{}, '{1 + latency + 2}, 1 + latency + 2,
                       '{}, '{}, latency + 5);
      // An edge with no dominant pin before it records nothing
      case_loop_events("edge in the start clock", p_value, '{}, '{0}, -1, '{}, '{}, latency + 3);
    end
    case_loop_saturation(DEFAULT_PRESCALER, SATURATION_EXTRA_CLOCKS);
    case_loop_saturation(1, 0);
  endtask

  // Bit stream with bit positions and segments as seg_fsm gives them: transmit point at position
  // 1, sample clock at SP. The bus echoes the pin (the transmit level in internal loopback) after
  // a random loop delay, sometimes with a remote node's dominant bit on top. Modes change at bit
  // boundaries with the transmit level recessive, as a commit does; fail-silent rises after a
  // sample point and clears at a bit boundary; resets in operation.
  task automatic random_frames(int bits);
    logic echo[$];
    logic bus_before;
    logic value;
    int same_left;
    int p_value;
    int prop_seg;
    int phase_seg1;
    int phase_seg2;
    int bit_len;
    int sp_pos;
    int ps1_start;
    int echo_delay;
    same_left = 0;
    value = RECESSIVE;
    bus_before = RECESSIVE;
    p_value = DEFAULT_PRESCALER;
    prop_seg = DEFAULT_PROP_SEG;
    phase_seg1 = DEFAULT_PHASE_SEG1;
    phase_seg2 = DEFAULT_PHASE_SEG2;
    echo_delay = 0;
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      logic enable;
      bit   remote;
      if ((bit_index % FRAME_RETIME_BITS) == 0) begin
        p_value = $urandom_range(FRAME_PRESCALER_MAX, 1);
        prop_seg = $urandom_range(FRAME_SEG_MAX, PROP_SEG_MIN);
        phase_seg1 = $urandom_range(FRAME_SEG_MAX, PHASE_SEG1_MIN);
        phase_seg2 = $urandom_range(FRAME_SEG_MAX, PHASE_SEG2_MIN);
      end
      bit_len = (1 + prop_seg + phase_seg1 + phase_seg2) * p_value;
      sp_pos = (1 + prop_seg + phase_seg1) * p_value;
      ps1_start = (1 + prop_seg) * p_value;
      if (same_left == 0) begin
        value = ~value;
        same_left = $urandom_range(MAX_SAME_BITS, 1);
        echo_delay = $urandom_range(sp_pos + p_value);
        if ($urandom_range(1) == 0) begin
          echo_delay = $urandom_range(p_value + LOOP_DELAY_FIXED_CLKS + ps1_start, 0);
        end
        cases++;
      end
      same_left--;
      enable = ($urandom_range(3) != 0);
      remote = ($urandom_range(FRAME_REMOTE_ONE_IN - 1) == 0);
      for (int position = 0; position < bit_len; position++) begin
        logic source;
        logic bus;
        if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
          quiet();
          apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
          cases++;
        end
        quiet();
        if (position == 0) begin
          prescaler = FIELD_W'(p_value);
          if ((models[0].tx_level_r == RECESSIVE) && (models[1].tx_level_r == RECESSIVE)) begin
            if ($urandom_range(FRAME_MODE_ONE_IN - 1) == 0) begin
              mode = op_mode_e'($urandom_range(3));
              mode_changes++;
            end
            if (fail_silent && ($urandom_range(FRAME_RECOVER_ONE_IN - 1) == 0)) fail_silent = 1'b0;
          end
        end
        if ((position > sp_pos) && !fail_silent && ($urandom_range(
                PER_MILLE - 1
            ) < FAIL_SILENT_PER_MILLE)) begin
          fail_silent = 1'b1;
          fail_silent_rises++;
        end
        tx_point = (position == 1);
        tx_bit = (position == 1) ? value : 1'($urandom_range(1));
        tx_enable = (position == 1) ? enable : 1'($urandom_range(1));
        sample_now = (position == sp_pos);
        segment = segment_at(position, p_value, ps1_start, sp_pos);
        source = (mode == MODE_LOOPBACK_INTERNAL) ? models[0].tx_level_r : models[0].can_tx_r;
        echo.push_back(source);
        while (echo.size() > echo_delay + 1) void'(echo.pop_front());
        bus = echo[0];
        if (remote && (position >= p_value)) bus = DOMINANT;
        rx_fall = (bus == DOMINANT) && (bus_before == RECESSIVE);
        bus_before = bus;
        sample_value = bus;
        if ($urandom_range(PER_MILLE - 1) < NOISE_PER_MILLE) sample_value = ~sample_value;
        tick();
      end
      cases++;
    end
    back_to_normal();
  endtask

  // Independent random strobes and levels in every clock, rx_fall and the segment included, in
  // one mode with a fixed prescaler; fail-silent toggles only while no window is open
  task automatic random_free_loop(op_mode_e mode_value, int p_value, int clocks);
    mode = mode_value;
    prescaler = FIELD_W'(p_value);
    for (int clock = 0; clock < clocks; clock++) begin
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
        quiet();
        apply_reset($urandom_range(MAX_RESET_CLOCKS, 1));
        cases++;
      end
      if (!models[0].armed && !models[1].armed && ($urandom_range(
              PER_MILLE - 1
          ) < FREE_FAIL_SILENT_PER_MILLE)) begin
        fail_silent = ~fail_silent;
        if (fail_silent) fail_silent_rises++;
      end
      tx_point = ($urandom_range(PER_MILLE - 1) < FREE_STROBE_PER_MILLE);
      sample_now = ($urandom_range(PER_MILLE - 1) < FREE_SAMPLE_PER_MILLE);
      rx_fall = ($urandom_range(PER_MILLE - 1) < FREE_FALL_PER_MILLE);
      segment = segment_e'($urandom_range(3));
      tx_bit = ($urandom_range(3) == 0) ? RECESSIVE : DOMINANT;
      tx_enable = 1'($urandom_range(1));
      sample_value = 1'($urandom_range(1));
      if (tx_point || sample_now || rx_fall) cases++;
      tick();
    end
    back_to_normal();
  endtask

  initial begin
    rst_n = 1'b1;
    tx_point = 1'b0;
    tx_bit = RECESSIVE;
    tx_enable = 1'b0;
    sample_now = 1'b0;
    sample_value = RECESSIVE;
    rx_fall = 1'b0;
    segment = SEG_SYNC;
    prescaler = FIELD_W'(DEFAULT_PRESCALER);
    mode = MODE_NORMAL;
    fail_silent = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    timeouts[0] = TIMEOUT_SMALL;
    timeouts[1] = TIMEOUT_LEAST;
    dominant_seen[0] = 0;
    dominant_seen[1] = 0;
    level_dominant_seen[0] = 0;
    level_dominant_seen[1] = 0;
    models[0] = new(TIMEOUT_SMALL);
    models[1] = new(TIMEOUT_LEAST);
    $display("tb_tx_ctrl: seed %0d, D %0d and %0d", seed, TIMEOUT_SMALL, TIMEOUT_LEAST);

    // Random initial state: random inputs without transmit points, then the reset values
    for (int clock = 0; clock < START_CLOCKS; clock++) begin
      tx_bit = 1'($urandom_range(1));
      tx_enable = 1'($urandom_range(1));
      sample_now = 1'($urandom_range(1));
      sample_value = 1'($urandom_range(1));
      rx_fall = 1'($urandom_range(1));
      segment = segment_e'($urandom_range(3));
      mode = op_mode_e'($urandom_range(3));
      fail_silent = 1'($urandom_range(1));
      tick();
    end
    quiet();
    mode = MODE_NORMAL;
    fail_silent = 1'b0;
    segment = SEG_SYNC;
    apply_reset(RESET_CLOCKS);
    if ((can_tx !== '1) || (tx_level !== '1) || (bit_error !== '0) || (tx_timeout_set !== '0) ||
        (tx_released !== '0) || (loop_valid !== '0) || (loop_late !== '0)) begin
      report_error($sformatf(
                   {
                     "reset values: o_can_tx %b o_tx_level %b o_bit_error %b set %b released %b ",
                     "loop %b %b"
                   },
                   can_tx,
                   tx_level,
                   bit_error,
                   tx_timeout_set,
                   tx_released,
                   loop_valid,
                   loop_late
                   ));
    end
    cases++;
    assertions_on = 1'b1;

    // Latch timing
    case_latch(DOMINANT, HOLD_CLOCKS);
    case_latch(RECESSIVE, HOLD_CLOCKS);
    case_latch(DOMINANT, 1);
    case_latch(RECESSIVE, 1);
    case_consecutive_points(TIMEOUT_LEAST - 1);

    // Every bit-error combination, in every mode
    for (int mode_index = 0; mode_index <= MODE_MAX; mode_index++) begin
      for (int enable = 0; enable < 2; enable++) begin
        for (int driven = 0; driven < 2; driven++) begin
          for (int sampled = 0; sampled < 2; sampled++) begin
            case_bit_error(op_mode_e'(mode_index), 1'(enable), 1'(driven), 1'(sampled));
          end
        end
      end
    end
    case_reset_clears_enable();

    // Transmit dominant timeout: transmit points at every spacing land before, in and after the
    // clock of the forced release of the shorter and the longer timeout
    for (int spacing = 1; spacing <= TIMEOUT_SMALL + 3; spacing++) begin
      case_timeout(MODE_NORMAL, spacing, TIMEOUT_SMALL + 2 + 2 * spacing, -1, DOMINANT);
    end
    case_timeout(MODE_NORMAL, TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 2, -1, DOMINANT);
    case_timeout(MODE_NORMAL, TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 3, -1, DOMINANT);
    // A transmit point in the clock of the forced release, offering either level
    case_timeout(MODE_NORMAL, TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 6, TIMEOUT_SMALL + 1, DOMINANT);
    case_timeout(MODE_NORMAL, TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 6, TIMEOUT_SMALL + 1, RECESSIVE);
    // The same release in the other modes that drive the transmit level
    for (int mode_index = 2; mode_index <= MODE_MAX; mode_index++) begin
      for (int spacing = 1; spacing <= TIMEOUT_SMALL + 3; spacing += MODE_SPACING_STEP) begin
        case_timeout(op_mode_e'(mode_index), spacing, TIMEOUT_SMALL + 2 + 2 * spacing, -1,
                     DOMINANT);
      end
      case_timeout(op_mode_e'(mode_index), TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 6, TIMEOUT_SMALL + 1,
                   RECESSIVE);
      case_timeout(op_mode_e'(mode_index), TIMEOUT_SMALL + 1, TIMEOUT_SMALL + 6, TIMEOUT_SMALL + 1,
                   DOMINANT);
    end
    case_listen_no_timeout();
    case_exact_limit();
    case_reset_in_release();

    // Operating modes and the fail-silent hold
    for (int mode_index = 0; mode_index <= MODE_MAX; mode_index++) begin
      case_mode_levels(op_mode_e'(mode_index));
      case_mode_switch(op_mode_e'(mode_index));
    end
    for (int rise = 0; rise <= FAIL_SILENT_RISE_MAX; rise++) begin
      case_fail_silent(MODE_NORMAL, rise);
      case_fail_silent(MODE_LOOPBACK_EXTERNAL, rise);
      case_fail_silent(MODE_LOOPBACK_INTERNAL, rise);
    end

    // Loop-delay measurement
    loop_directed_cases();

    random_bits(RANDOM_BITS);
    recover();
    random_free(FREE_CLOCKS);
    recover();
    random_frames(FRAME_BITS);
    for (int mode_index = 0; mode_index <= MODE_MAX; mode_index++) begin
      random_free_loop(op_mode_e'(mode_index), 1 + (mode_index * 2), FREE_LOOP_CLOCKS);
    end
    random_free_loop(MODE_NORMAL, PRESCALER_MAX, FREE_LOOP_CLOCKS);

    $display("tb_tx_ctrl: %0d clock compares, %0d loop-delay records (%0d late)", checks,
             loop_records, loop_late_records);
    $display("tb_tx_ctrl: %0d directed loop-delay cases, %0d mode changes, %0d fail-silent rises",
             loop_directed, mode_changes, fail_silent_rises);
    if ((loop_records == 0) || (loop_late_records == 0) || (mode_changes == 0) ||
        (fail_silent_rises == 0)) begin
      report_error("a feature was never exercised");
    end
    $display("RESULT tb_tx_ctrl cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_tx_ctrl: %0d errors", errors);
  end

  // Values of the previous clocks, for the assertions
  logic rst_n_before;
  logic tx_point_before;
  logic sample_now_before;
  logic rx_fall_before;
  logic hold_pin_before;
  logic hold_pin_two_before;
  logic hold_level_before;
  logic hold_level_two_before;
  logic follow_before;
  logic [NUM_DUTS-1:0] can_tx_before;
  logic [NUM_DUTS-1:0] level_before;
  logic [NUM_DUTS-1:0] released_before;

  always @(posedge clk) begin
    rst_n_before <= rst_n;
    tx_point_before <= tx_point;
    sample_now_before <= sample_now;
    rx_fall_before <= rx_fall;
    hold_level_before <= (mode == MODE_LISTEN_ONLY) || fail_silent;
    hold_level_two_before <= hold_level_before;
    hold_pin_before <= (mode == MODE_LISTEN_ONLY) || (mode == MODE_LOOPBACK_INTERNAL)
        || fail_silent;
    hold_pin_two_before <= hold_pin_before;
    follow_before <= mode_drives_pin(mode) && !fail_silent;
    can_tx_before <= can_tx;
    level_before <= tx_level;
    released_before <= tx_released;
  end

  // Independent of the models: the flops change only after a transmit point, a forced release,
  // a reset, or where a hold starts or ends; released means recessive; the strobe marks the start
  // of the release; a bit error follows a sample clock; the holds give recessive; the pin follows
  // the transmit level where the mode drives it; a record follows an edge; reset values.
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_checks
    a_output_holds :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     (can_tx[dut] != can_tx_before[dut])
                     |-> tx_point_before || !rst_n_before || tx_timeout_set[dut] || hold_pin_before
                     || hold_pin_two_before)
    else report_error("assertion: o_can_tx changed without a transmit point, release or reset");

    a_level_holds :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     (tx_level[dut] != level_before[dut])
                     |-> tx_point_before || !rst_n_before || tx_timeout_set[dut]
                     || hold_level_before || hold_level_two_before)
    else report_error("assertion: o_tx_level changed without a transmit point, release or reset");

    a_released_recessive :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     tx_released[dut] |-> (can_tx[dut] == RECESSIVE)
                     && (tx_level[dut] == RECESSIVE))
    else report_error("assertion: o_tx_released with o_can_tx or o_tx_level dominant");

    a_set_starts_release :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     tx_timeout_set[dut] |-> tx_released[dut] && !released_before[dut])
    else report_error("assertion: o_tx_timeout_set not at the start of a release");

    a_error_after_sample :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     bit_error[dut] |-> sample_now_before && rst_n_before)
    else report_error("assertion: o_bit_error not in the clock after a sample clock");

    a_hold_pin_recessive :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     hold_pin_before && rst_n_before |-> can_tx[dut] == RECESSIVE)
    else report_error("assertion: o_can_tx dominant after a hold clock");

    a_hold_level_recessive :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     hold_level_before && rst_n_before |-> tx_level[dut] == RECESSIVE)
    else report_error("assertion: o_tx_level dominant after a LISTEN_ONLY or fail-silent clock");

    a_pin_follows_level :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     follow_before && rst_n_before |-> can_tx[dut] == tx_level[dut])
    else report_error("assertion: o_can_tx differs from o_tx_level in a driving mode");

    a_record_after_edge :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     loop_valid[dut] |-> rx_fall_before && rst_n_before)
    else report_error("assertion: o_loop_valid not in the clock after rx_fall");

    a_late_with_record :
    assert property (@(posedge clk) disable iff (!assertions_on) loop_late[dut] |-> loop_valid[dut])
    else report_error("assertion: o_loop_late without o_loop_valid");

    a_reset_values :
    assert property (@(posedge clk) disable iff (!assertions_on)
                     !rst_n_before |-> can_tx[dut] && tx_level[dut] && !bit_error[dut]
                     && !tx_timeout_set[dut] && !tx_released[dut] && !loop_valid[dut]
                     && !loop_late[dut])
    else report_error("assertion: outputs not at reset values after a reset clock");
  end

endmodule
