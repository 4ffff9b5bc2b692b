// Combined worst case: a remote node at +1 % and at -1 % across a 1.0 us round-trip loop delay,
// with noise pulses shorter than a quantum on the DUT's receive pin, in arbitration (each node
// winning and losing late in the arbitration field) and in reception of worst-case stuffing
// patterns both ways. No sampling error, no arbitration disagreement; the bus is decoded by an
// independent CAN decoder.
`timescale 1ns / 1ps
module tb_top_worst_case;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;
  import olive_sync_tb_contest_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam real QUANTUM_NS = CLOCK_PERIOD_NS * DEFAULT_PRESCALER;
  localparam int PHASES = 2;
  localparam real OFFSET_PPM[PHASES] = '{10000.0, -10000.0};
  localparam int ROUND_TRIP_NS = 1000;
  // Contests per phase: leader x winner, twice, over different identifier pairs
  localparam int ROUNDS_PER_PHASE = 8;
  localparam int SPLITS = 3;
  localparam int SPLIT_SHARE[SPLITS] = '{2, 1, 3};
  localparam int QUARTERS = 4;
  localparam int LEAD_ID = 'h7E0;
  localparam int CONTEST_DLC_MAX = 2;
  localparam int GAP_BITS = 2;
  localparam int LEAD_START_BITS = 20;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int RANDOM_FRAMES = 6;
  localparam int DUT_FRAMES = 4;
  localparam int POLL_NS = 100;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  // The DUT's RXD delay is a delay line in the bench, so the noise source sees every edge at the
  // pin this far ahead; the rest of the round trip is split by share quarters as elsewhere
  localparam real LOOKAHEAD_NS = 300.0;
  localparam real SPLIT_NS = ROUND_TRIP_NS - LOOKAHEAD_NS;
  localparam int DUT_PIECES = 3;
  localparam int REMOTE_PIECES = 4;
  // Noise: pulses shorter than a quantum, placed where the glitch rule promises no effect: they
  // start at least one quantum and one clock after every real edge at the pin and end at least
  // one quantum before the next, each with one more clock for the synchronizer's uncertainty
  localparam int NOISE_WIDTH_MIN_NS = 5;
  localparam int NOISE_WIDTH_MAX_NS = 120;
  localparam int NOISE_GAP_MIN_NS = 150;
  localparam int NOISE_GAP_MAX_NS = 1500;
  localparam real NOISE_AFTER_EDGE_NS = QUANTUM_NS + 2 * CLOCK_PERIOD_NS;
  localparam real NOISE_BEFORE_EDGE_NS = QUANTUM_NS + CLOCK_PERIOD_NS;
  localparam real NOISE_START_SLACK_NS = 1.0;
  localparam real EDGE_MEMORY_NS = 2000.0;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side: the transceiver's RXD, the delay line, and the noise on top
  logic xcvr_rxd;
  logic clean_rxd;
  logic noise_flip;
  logic remote_txd;
  logic remote_rxd;

  initial clean_rxd = 1'b1;
  always @(xcvr_rxd) clean_rxd <= #(LOOKAHEAD_NS * 1ns) xcvr_rxd;
  assign can_rx = clean_rxd ^ noise_flip;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_worst_case"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .STREAM         (1'b1),
      .REMOTES        (1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (xcvr_rxd),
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

  olive_sync_tb_noise u_noise (.o_flip(noise_flip));

  // Noise source: the times at which the pin will change are known LOOKAHEAD_NS ahead
  realtime pin_edges[$];
  bit noise_on;
  int noise_pulses;
  int noise_skipped;
  int noise_width_max;

  always @(xcvr_rxd) pin_edges.push_back($realtime + LOOKAHEAD_NS);

  function automatic bit noise_window_clear(input realtime start, input int width_ns);
    foreach (pin_edges[i]) begin
      if ((pin_edges[i] > start - NOISE_AFTER_EDGE_NS) &&
          (pin_edges[i] < start + NOISE_START_SLACK_NS + width_ns + NOISE_BEFORE_EDGE_NS)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin : p_noise
    int gap_ns;
    int width_ns;
    noise_on = 1'b0;
    noise_pulses = 0;
    noise_skipped = 0;
    noise_width_max = 0;
    forever begin
      gap_ns   = int'($urandom_range(NOISE_GAP_MAX_NS, NOISE_GAP_MIN_NS));
      width_ns = int'($urandom_range(NOISE_WIDTH_MAX_NS, NOISE_WIDTH_MIN_NS));
      #(gap_ns * 1ns);
      while ((pin_edges.size() > 0) && (pin_edges[0] < $realtime - EDGE_MEMORY_NS)) begin
        void'(pin_edges.pop_front());
      end
      if (noise_on) begin
        if (noise_window_clear($realtime, width_ns)) begin
          u_noise.pulse(0, width_ns);
          noise_pulses++;
          if (width_ns > noise_width_max) noise_width_max = width_ns;
        end else begin
          noise_skipped++;
        end
      end
    end
  end

  can_trace_log bus_log;
  arbitration_contest contest;
  int seed;
  string outdir;
  int errors;
  int cases;
  int rounds;
  int round_errors;
  int disagreements;
  real offset_ppm;

  task automatic fail(input string what);
    errors++;
    round_errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  // Round trip of ROUND_TRIP_NS: the DUT's RXD (the delay line) takes LOOKAHEAD_NS, the DUT's
  // TXD and cable share quarters of the rest in three equal pieces (TXD, cable both ways), the
  // remote side the other quarters in four (TXD, RXD, cable both ways)
  task automatic set_split(input int share);
    real dut_piece;
    real remote_piece;
    dut_piece = SPLIT_NS * share / (QUARTERS * DUT_PIECES);
    remote_piece = SPLIT_NS * (QUARTERS - share) / (QUARTERS * REMOTE_PIECES);
    u_harness.set_dut_delays(dut_piece, 0.0);
    u_harness.set_dut_cable(dut_piece);
    u_harness.set_remote_delays(0, remote_piece, remote_piece);
    u_harness.set_remote_cable(0, remote_piece);
  endtask

  // Waits until both nodes have nothing to send and the bus is idle
  task automatic wait_quiet(input int frames);
    contest.wait_quiet(frames);
    foreach (contest.failures[i]) fail(contest.failures[i]);
    contest.failures.delete();
  endtask

  // One contest (shared with the other arbitration benches), then the bit interface of the
  // node behind olive_sync
  task automatic run_round(input int share, input bit dut_leads, input bit dut_wins,
                           input int kind);
    int stream_errors_before;
    int bit_errors_before;
    int excused_before;
    round_errors = 0;
    set_split(share);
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
      $display("INFO failed round: %0.0f ppm, DUT share %0d/4, leader %s, winner %s, kind %0d",
               offset_ppm, share, arbitration_contest::node_name(dut_leads),
               arbitration_contest::node_name(dut_wins), kind);
    end
  endtask

  // Every frame one node sent must be the next frame the other received, unchanged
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

  // Runs of five with the stuff bit starting the next run: ten bits between edges
  function automatic void worst_frames(ref can_frame frames[$]);
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h83E0F83E0F83E0F8));
    frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'hF83E0F83E0F83E0F));
    frames.push_back(make_frame(1'b0, ID_BASE_LEGAL_MAX, 1'b0, 8, 64'h00000000FFFFFFFF));
    frames.push_back(make_frame(1'b1, 'h00000000, 1'b0, 8, 64'hFFFFFFFF00000000));
  endfunction

  initial begin
    int phase_error_reg;
    int limited_reg;
    int limited_total;
    int phase_error_largest;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    rounds = 0;
    disagreements = 0;
    limited_total = 0;
    phase_error_largest = 0;
    offset_ppm = 0.0;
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
    set_split(SPLIT_SHARE[0]);
    u_harness.open_trace({outdir, "/tb_top_worst_case.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);
    noise_on = 1'b1;
    for (int phase = 0; phase < PHASES; phase++) begin
      can_frame frames[$];
      int errors_before;
      offset_ppm = OFFSET_PPM[phase];
      u_remote.set_ppm(offset_ppm);
      // Reset in operation: the DUT restarts between frames while the remote keeps running
      #(CLOCK_PERIOD_NS * $urandom_range(BIT_CLOCKS * 2, 1));
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (RESET_CLOCKS) @(posedge clk);
      rst_n <= 1'b1;
      wait_bits(SETTLE_BITS);
      errors_before = errors;
      for (int round = 0; round < ROUNDS_PER_PHASE; round++) begin
        run_round(SPLIT_SHARE[(phase+round)%SPLITS], round[1], round[0],
                  (phase * ROUNDS_PER_PHASE + round + seed) % PAIR_KINDS);
        rounds++;
        if (round_errors != 0) disagreements++;
      end
      // Reception both ways: worst-case stuffing and random frames back to back
      frames.delete();
      worst_frames(frames);
      for (int i = 0; i < RANDOM_FRAMES; i++) frames.push_back(random_frame(1'b1));
      foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
      wait_quiet(frames.size());
      frames.delete();
      worst_frames(frames);
      for (int i = 0; i < DUT_FRAMES; i++) u_harness.u_stream.engine.queue_frame(frames[i]);
      wait_quiet(DUT_FRAMES);
      u_harness.read_reg16(ADDR_PHASE_ERROR_MAX_LO, phase_error_reg);
      u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, limited_reg);
      limited_total += limited_reg;
      if (phase_error_reg > phase_error_largest) phase_error_largest = phase_error_reg;
      $write("PHASE offset_ppm=%0.0f rounds=%0d errors=%0d ", offset_ppm, ROUNDS_PER_PHASE,
             errors - errors_before);
      $display("PHASE_ERROR_MAX=%0d clocks RESYNC_LIMITED_COUNT=%0d noise_pulses=%0d",
               phase_error_reg, limited_reg, noise_pulses);
    end
    noise_on = 1'b0;
    check_delivery("remote to dut", u_remote.engine.sent, u_harness.u_stream.engine.received);
    check_delivery("dut to remote", u_harness.u_stream.engine.sent, u_remote.engine.received);
    cases += u_harness.u_stream.engine.bits_sampled + u_harness.u_stream.checks;
    if (u_harness.u_stream.bit_errors_seen != u_harness.u_stream.bit_errors_ack + u_harness.u_stream.bit_errors_arbitration) begin
      errors++;
      $display(
          "ERROR %0d bit errors outside arbitration and the ACK slot of own frames",
          u_harness.u_stream.bit_errors_seen - u_harness.u_stream.bit_errors_ack - u_harness.u_stream.bit_errors_arbitration);
    end
    if (noise_pulses == 0) begin
      errors++;
      $display("ERROR no noise pulse injected");
    end
    u_harness.close_trace();
    if (!bus_log.write({outdir, "/tb_top_worst_case.frames"})) begin
      errors++;
      $display("ERROR cannot write the frames file");
    end
    $write("FIGURE tb_top_worst_case errors=%0d disagreements=%0d target=0 ", errors,
           disagreements);
    $write("offsets=+10000,-10000 ppm round_trip=%0d ns rounds=%0d frames=%0d ", ROUND_TRIP_NS,
           rounds, bus_log.size());
    $write("noise_pulses=%0d width=%0d..%0d ns (largest %0d) skipped_near_edges=%0d ",
           noise_pulses, NOISE_WIDTH_MIN_NS, NOISE_WIDTH_MAX_NS, noise_width_max, noise_skipped);
    $display("PHASE_ERROR_MAX=%0d clocks RESYNC_LIMITED_COUNT=%0d", phase_error_largest,
             limited_total);
    $display("RESULT tb_top_worst_case cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_worst_case failed");
  end

  // Assertions
  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.mode == MODE_NORMAL)
  else $error("o_mode %0d, the mode is never changed here", u_harness.mode);

endmodule
