// Target test: no arbitration disagreement for a round-trip loop delay of up to 1.0 us. The node
// behind olive_sync (the bit-stream model) and a remote node contend with identifiers that differ
// late in the arbitration field, each winning and losing, for delays 0 to 1000 ns in 50 ns steps.
// Every round also checks the own loop-delay registers and the late flag over SPI; past the target
// the sweep goes on to the first disagreement, which is reported as the margin.
`timescale 1ns / 1ps
module tb_top_loop_delay;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;
  import olive_sync_tb_contest_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int DELAY_STEP_NS = 50;
  localparam int DELAY_MAX_NS = 1000;
  localparam int DELAY_TARGET_NS = 1000;
  localparam int DELAY_STEPS = DELAY_MAX_NS / DELAY_STEP_NS + 1;
  // Leader (who sent the frame before the contest) x winner
  localparam int ROUNDS_PER_DELAY = 4;
  // Share of the loop delay on the DUT side, in quarters, rotated over the rounds
  localparam int SPLITS = 3;
  localparam int SPLIT_SHARE[SPLITS] = '{2, 1, 3};
  localparam int QUARTERS = 4;
  localparam int LEAD_ID = 'h7E0;
  localparam int CONTEST_DLC_MAX = 2;
  localparam int GAP_BITS = 2;
  localparam int LEAD_START_BITS = 20;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int POLL_NS = 100;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  // Margin sweep past the target, stopped at the first disagreement
  localparam int MARGIN_MAX_NS = 2000;
  // Loop-delay registers: one count per clock of pin-to-pin delay, floor(L / 25 ns)
  localparam int CLOCK_PS = 25_000;
  localparam int PS_PER_NS = 1000;
  localparam int LOOP_LATENCY_CLOCKS = DEFAULT_PRESCALER + SYNC_STAGES + 1;
  // Own-loop budget: a record at or above it comes after the end of PROP_SEG
  localparam int OWN_LOOP_BUDGET_CLOCKS = DEFAULT_PROP_SEG * DEFAULT_PRESCALER - SYNC_STAGES - 3;
  // Position of the pin's dominant edge in a bit that starts at its transmit point
  localparam int PIN_DOMINANT_POSITION = 2;
  localparam int SAMPLE_CLOCK = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1)
                                * DEFAULT_PRESCALER;
  // Own loops on either side of the budget, with a short remote side: the round trip stays
  // within the target
  localparam int BOUNDARY_CASES = 3;
  localparam int BOUNDARY_OWN_PS[BOUNDARY_CASES] = '{874_000, 875_000, 700_000};
  localparam int BOUNDARY_REMOTE_NS = 100;
  localparam int LOOP_REG_BYTES = 4;
  localparam logic [7:0] CLEAR_COUNTERS_VALUE = 8'h01;
  localparam logic [7:0] LOOP_LATE_MASK = 8'h01 << FLAG2_LOOP_DELAY_LATE;

  logic clk;
  logic rst_n;

  logic can_rx;

  logic remote_txd;
  logic remote_rxd;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_loop_delay"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .STREAM         (1'b1),
      .REMOTES        (1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd(remote_txd),
      .o_remote_rxd(remote_rxd),
      .o_bus_line  ()
  );

  olive_sync_tb_remote_node #(
      .NAME("remote")
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  can_trace_log bus_log;
  arbitration_contest contest;
  int seed;
  string outdir;
  int errors;
  int cases;
  int rounds;
  int round_errors;
  // Past the target a disagreement is what the margin sweep looks for, not an error
  bit margin_phase;
  int margin_disagreements;
  // Own loop of the DUT side in force: its TXD, its cable both ways and its RXD
  longint own_loop_ps;
  int loop_checks;
  int loop_mismatches;
  int late_rounds;
  int largest_own_clocks;

  task automatic fail(input string what);
    round_errors++;
    if (margin_phase) begin
      margin_disagreements++;
      $display("MARGIN %s at %0.0f ns", what, $realtime);
    end else begin
      errors++;
      $display("ERROR %s at %0.0f ns", what, $realtime);
    end
  endtask

  task automatic register_fail(input string what);
    errors++;
    loop_mismatches++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  // Round-trip loop delay T: from a TXD edge of one node to the RXD of the other and back, that
  // is t_txd(DUT) + t_rxd(DUT) + t_txd(remote) + t_rxd(remote) + 2 x (cable(DUT) + cable(remote)),
  // each cable running from its node to the wired-AND junction. The nodes' own latencies (the
  // DUT's synchronizer, filter and output flop; the remote's clock) come on top. T is split with
  // share quarters on the DUT side: its TXD, RXD and cable each take share x T / 16, the remote
  // side the rest in the same way.
  task automatic set_loop_delay(input int loop_ns, input int share);
    u_harness.set_loop_split(real'(loop_ns), share);
    own_loop_ps = longint'(loop_ns) * PS_PER_NS * share / QUARTERS;
  endtask

  // The same split with the DUT's own loop and the remote's given directly, each cut in four
  task automatic set_own_loops(input longint dut_own_ps, input int remote_own_ns);
    u_harness.set_own_loops(real'(dut_own_ps) / PS_PER_NS, real'(remote_own_ns));
    own_loop_ps = dut_own_ps;
  endtask

  // Before a round on a quiet bus: statistics and the late flag start from zero
  task automatic clear_loop_records();
    u_harness.write_reg(ADDR_CONTROL, CLEAR_COUNTERS_VALUE);
    u_harness.write_reg(ADDR_FLAGS2, LOOP_LATE_MASK);
  endtask

  // After a round: every record is the DUT's own echo (its SOF, its bits after arbitration, the
  // ACK it gives), or an earlier edge of the remote, which gives a smaller record. The last
  // frame of a round holds own echoes only, so LAST and MAX both read floor(L / 25 ns).
  task automatic check_loop_records(input string where);
    logic [63:0] data;
    int expected_clocks;
    int last_clocks;
    int max_clocks;
    bit late_expected;
    bit late_read;
    expected_clocks = int'(own_loop_ps / CLOCK_PS);
    // An echo after the sample clock closes the window: no record to check
    if (PIN_DOMINANT_POSITION + expected_clocks + LOOP_LATENCY_CLOCKS >= SAMPLE_CLOCK) return;
    u_harness.spi_read(ADDR_LOOP_DELAY_LAST_LO, LOOP_REG_BYTES, data);
    last_clocks = int'(data[15:0]);
    max_clocks  = int'(data[31:16]);
    u_harness.spi_read(ADDR_FLAGS2, 1, data);
    late_read = data[FLAG2_LOOP_DELAY_LATE];
    late_expected = expected_clocks >= OWN_LOOP_BUDGET_CLOCKS;
    loop_checks++;
    cases++;
    if (late_expected) late_rounds++;
    if (expected_clocks > largest_own_clocks) largest_own_clocks = expected_clocks;
    if (last_clocks != expected_clocks) begin
      register_fail($sformatf(
                    "%s: LOOP_DELAY_LAST %0d clocks, own loop %0.3f ns gives %0d",
                    where,
                    last_clocks,
                    real'(own_loop_ps) / PS_PER_NS,
                    expected_clocks
                    ));
    end
    if (max_clocks != expected_clocks) begin
      register_fail($sformatf(
                    "%s: LOOP_DELAY_MAX %0d clocks, own loop %0.3f ns gives %0d",
                    where,
                    max_clocks,
                    real'(own_loop_ps) / PS_PER_NS,
                    expected_clocks
                    ));
    end
    if (late_read != late_expected) begin
      register_fail($sformatf(
                    "%s: LOOP_DELAY_LATE %0d with a record of %0d clocks, budget %0d clocks",
                    where,
                    late_read,
                    expected_clocks,
                    OWN_LOOP_BUDGET_CLOCKS
                    ));
    end
  endtask

  // One contest (shared with the other arbitration benches), then the bit interface of the
  // node behind olive_sync and the own loop-delay records
  task automatic run_round(input int loop_ns, input int share, input bit dut_leads,
                           input bit dut_wins, input int kind);
    int stream_errors_before;
    int bit_errors_before;
    int excused_before;
    round_errors = 0;
    // Share 0: the delays were set by set_own_loops before the round
    if (share > 0) set_loop_delay(loop_ns, share);
    clear_loop_records();
    wait_bits(GAP_BITS);
    stream_errors_before = u_harness.u_stream.errors;
    bit_errors_before = u_harness.u_stream.bit_errors_seen;
    excused_before = u_harness.u_stream.bit_errors_ack + u_harness.u_stream.bit_errors_arbitration;
    contest.run(dut_leads, dut_wins, kind);
    foreach (contest.failures[i]) fail(contest.failures[i]);
    if (contest.aborted) return;
    cases++;
    if (u_harness.u_stream.errors != stream_errors_before) fail("bit interface errors");
    if ((u_harness.u_stream.bit_errors_seen - bit_errors_before)
        != (u_harness.u_stream.bit_errors_ack + u_harness.u_stream.bit_errors_arbitration - excused_before)) begin
      fail("bit error outside arbitration and the ACK slot");
    end
    if (round_errors != 0) begin
      $display("INFO failed round: loop %0d ns, DUT share %0d/4, leader %s, winner %s, kind %0d",
               loop_ns, share, arbitration_contest::node_name(dut_leads),
               arbitration_contest::node_name(dut_wins), kind);
    end else begin
      check_loop_records($sformatf(
                         "loop %0d ns, DUT share %0d/4, leader %s, winner %s",
                         loop_ns,
                         share,
                         arbitration_contest::node_name(
                             dut_leads
                         ),
                         arbitration_contest::node_name(
                             dut_wins
                         )
                         ));
    end
  endtask

  // Frames each node sent must be what the other received, in order
  task automatic check_delivery(input string direction, input can_frame sent[$],
                                input can_frame received[$]);
    if (received.size() != sent.size()) begin
      errors++;
      $display("ERROR %s: %0d frames sent, %0d received", direction, sent.size(), received.size());
    end
    for (int i = 0; i < sent.size(); i++) begin
      cases++;
      if ((i >= received.size()) || !received[i].equals(sent[i])) begin
        errors++;
        $display("ERROR %s frame %0d: sent %s, received %s", direction, i, sent[i].to_string(),
                 (i < received.size()) ? received[i].to_string() : "nothing");
      end
    end
  endtask

  initial begin
    int largest_clean_ns;
    bit sweep_clean;
    int reset_round;
    int round_index;
    int delay_errors;
    int target_rounds;
    int target_frames;
    int target_joins;
    int margin_clean_ns;
    int first_disagreement_ns;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    rounds = 0;
    margin_phase = 1'b0;
    margin_disagreements = 0;
    own_loop_ps = 0;
    loop_checks = 0;
    loop_mismatches = 0;
    late_rounds = 0;
    largest_own_clocks = 0;
    rst_n = 1'b0;
    bus_log = new();
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    contest = new(
        u_harness.u_stream.engine,
        u_remote.engine,
        bus_log,
        BIT_NS,
        LEAD_ID,
        CONTEST_DLC_MAX,
        LEAD_START_BITS,
        FRAME_WAIT_BITS,
        POLL_NS
    );
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_loop_delay.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);
    largest_clean_ns = -1;
    sweep_clean = 1'b1;
    reset_round = $urandom_range(DELAY_STEPS * ROUNDS_PER_DELAY - 1, 1);
    round_index = 0;
    for (int step = 0; step < DELAY_STEPS; step++) begin
      int loop_ns;
      loop_ns = step * DELAY_STEP_NS;
      // Disagreements only: a loop-delay register mismatch is counted on its own
      delay_errors = errors - loop_mismatches;
      for (int round = 0; round < ROUNDS_PER_DELAY; round++) begin
        // Reset in operation, between two contests
        if (round_index == reset_round) begin
          @(posedge clk);
          rst_n <= 1'b0;
          repeat (RESET_CLOCKS) @(posedge clk);
          rst_n <= 1'b1;
          wait_bits(SETTLE_BITS);
        end
        run_round(loop_ns, SPLIT_SHARE[(step+round)%SPLITS], round[1], round[0],
                  (step * ROUNDS_PER_DELAY + round + seed) % PAIR_KINDS);
        round_index++;
        rounds++;
      end
      if (errors - loop_mismatches != delay_errors) sweep_clean = 1'b0;
      if (sweep_clean) largest_clean_ns = loop_ns;
      $display("DELAY loop=%0d ns rounds=%0d disagreements=%0d", loop_ns, ROUNDS_PER_DELAY,
               errors - loop_mismatches - delay_errors);
    end
    target_rounds = rounds;
    target_frames = bus_log.size();
    target_joins  = u_harness.u_stream.engine.joined_starts + u_remote.engine.joined_starts;
    // The late flag at the own-loop budget: one clock below it, exactly at it, and well below
    for (int boundary = 0; boundary < BOUNDARY_CASES; boundary++) begin
      int loop_ns;
      loop_ns = BOUNDARY_OWN_PS[boundary] / PS_PER_NS + BOUNDARY_REMOTE_NS;
      for (int round = 0; round < ROUNDS_PER_DELAY; round++) begin
        set_own_loops(BOUNDARY_OWN_PS[boundary], BOUNDARY_REMOTE_NS);
        run_round(loop_ns, 0, round[1], round[0], (boundary + round + seed) % PAIR_KINDS);
      end
      $display("BOUNDARY own_loop=%0.3f ns record=%0d clocks budget=%0d clocks late_expected=%0d",
               real'(BOUNDARY_OWN_PS[boundary]) / PS_PER_NS, BOUNDARY_OWN_PS[boundary] / CLOCK_PS,
               OWN_LOOP_BUDGET_CLOCKS,
               (BOUNDARY_OWN_PS[boundary] / CLOCK_PS) >= OWN_LOOP_BUDGET_CLOCKS);
    end
    check_delivery("remote to dut", u_remote.engine.sent, u_harness.u_stream.engine.received);
    check_delivery("dut to remote", u_harness.u_stream.engine.sent, u_remote.engine.received);
    u_harness.close_trace();
    if (!bus_log.write({outdir, "/tb_top_loop_delay.frames"})) begin
      errors++;
      $display("ERROR cannot write the frames file");
    end
    if (largest_clean_ns < DELAY_TARGET_NS) begin
      errors++;
      $display("ERROR arbitration disagreement below the %0d ns target", DELAY_TARGET_NS);
    end
    $write("FIGURE tb_top_loop_delay largest_loop_delay_without_disagreement=%0d ns ",
           largest_clean_ns);
    $write("target>=%0d ns swept=0..%0d ns step %0d ns ", DELAY_TARGET_NS, DELAY_MAX_NS,
           DELAY_STEP_NS);
    $display("rounds=%0d frames=%0d joins_in_intermission=%0d", target_rounds, target_frames,
             target_joins);

    // Margin: past the target, up to the first disagreement. The bus trace ends above, so the
    // independent decode covers the target sweep; a disagreement here is a figure, not an error.
    margin_phase = 1'b1;
    u_harness.u_stream.engine.report_errors = 1'b0;
    u_remote.engine.report_errors = 1'b0;
    margin_clean_ns = (largest_clean_ns >= DELAY_TARGET_NS) ? DELAY_MAX_NS : -1;
    first_disagreement_ns = -1;
    for (
        int step = DELAY_STEPS;
        (margin_clean_ns >= 0) && (first_disagreement_ns < 0) &&
         (step * DELAY_STEP_NS <= MARGIN_MAX_NS);
        step++
    ) begin
      int loop_ns;
      int step_disagreements;
      loop_ns = step * DELAY_STEP_NS;
      step_disagreements = margin_disagreements;
      for (int round = 0; (round < ROUNDS_PER_DELAY) && (first_disagreement_ns < 0); round++) begin
        run_round(loop_ns, SPLIT_SHARE[(step+round)%SPLITS], round[1], round[0],
                  (step * ROUNDS_PER_DELAY + round + seed) % PAIR_KINDS);
        if (round_errors != 0) first_disagreement_ns = loop_ns;
      end
      if (first_disagreement_ns < 0) margin_clean_ns = loop_ns;
      $display("MARGIN loop=%0d ns disagreements=%0d", loop_ns,
               margin_disagreements - step_disagreements);
    end
    margin_phase = 1'b0;
    $write("FIGURE tb_top_loop_delay margin_loop_delay_without_disagreement=%0d ns ",
           margin_clean_ns);
    $write("first_disagreement=%0d ns (-1: none) swept=%0d..%0d ns step %0d ns ",
           first_disagreement_ns, DELAY_MAX_NS + DELAY_STEP_NS, MARGIN_MAX_NS, DELAY_STEP_NS);
    $display("pass criterion: none up to %0d ns", DELAY_TARGET_NS);
    $write("FIGURE tb_top_loop_delay loop_delay_register_checks=%0d mismatches=%0d ", loop_checks,
           loop_mismatches);
    $write("largest_own_loop=%0d clocks (%0d ns) late_budget=%0d clocks (%0d ns) ",
           largest_own_clocks, largest_own_clocks * CLOCK_PS / PS_PER_NS, OWN_LOOP_BUDGET_CLOCKS,
           OWN_LOOP_BUDGET_CLOCKS * CLOCK_PS / PS_PER_NS);
    $display("late_rounds=%0d", late_rounds);
    if (loop_checks == 0) begin
      errors++;
      $display("ERROR no loop-delay record checked");
    end
    $display("RESULT tb_top_loop_delay cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_loop_delay failed");
  end

  // Assertions
  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.mode == MODE_NORMAL)
  else $error("o_mode %0d, the mode is never changed here", u_harness.mode);

  a_bit_error_transmitting :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.bit_error |-> u_harness.sample_point)
  else $error("o_bit_error outside a sample point");

endmodule
