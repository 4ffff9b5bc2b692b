// Combined worst case: a remote node at +1 % and at -1 % across a 1.0 us round-trip loop delay,
// with noise pulses shorter than a quantum on the DUT's receive pin, in arbitration (each node
// winning and losing late in the arbitration field) and in reception of worst-case stuffing
// patterns both ways. No sampling error, no arbitration disagreement; the bus is decoded by an
// independent CAN decoder.
`timescale 1ns / 1ps
module tb_top_worst_case;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam real QUANTUM_NS = CLOCK_PERIOD_NS * DEFAULT_PRESCALER;
  localparam int NODES = 2;
  localparam int DUT_NODE = 0;
  localparam int REMOTE_NODE = 1;
  localparam int PHASES = 2;
  localparam real OFFSET_PPM[PHASES] = '{10000.0, -10000.0};
  localparam int ROUND_TRIP_NS = 1000;
  // Contests per phase: leader x winner, twice, over different identifier pairs
  localparam int ROUNDS_PER_PHASE = 8;
  localparam int PAIR_KINDS = 6;
  localparam int SPLITS = 3;
  localparam int SPLIT_SHARE[SPLITS] = '{2, 1, 3};
  localparam int QUARTERS = 4;
  localparam int LEAD_ID = 'h7E0;
  localparam int CONTEST_DLC_MAX = 2;
  localparam int GAP_BITS = 2;
  localparam int LEAD_START_BITS = 20;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int FRAMES_PER_ROUND = 3;
  localparam int RANDOM_FRAMES = 6;
  localparam int DUT_FRAMES = 4;
  localparam int POLL_NS = 100;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int REG16_BYTES = 2;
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

  // DUT pins
  logic can_rx;
  logic can_tx;
  logic spi_sclk;
  logic spi_cs_n;
  logic spi_mosi;
  logic spi_miso;
  logic spi_miso_oe;
  logic tx_bit;
  logic tx_enable;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic bit_error;
  logic hard_sync;
  logic resync;
  logic bus_idle;
  logic hs_enabled;
  logic irq;
  logic [1:0] mode;

  // Bus side: the transceiver's RXD, the delay line, and the noise on top
  logic xcvr_rxd;
  logic clean_rxd;
  logic noise_flip;
  logic remote_txd;
  logic remote_rxd;
  logic [NODES-1:0] bus_tx;
  logic [NODES-1:0] bus_rx;
  logic bus_line;

  initial clean_rxd = 1'b1;
  always @(xcvr_rxd) clean_rxd <= #(LOOKAHEAD_NS * 1ns) xcvr_rxd;
  assign can_rx = clean_rxd ^ noise_flip;

  olive_sync_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_can_rx      (can_rx),
      .o_can_tx      (can_tx),
      .i_spi_sclk    (spi_sclk),
      .i_spi_cs_n    (spi_cs_n),
      .i_spi_mosi    (spi_mosi),
      .o_spi_miso    (spi_miso),
      .o_spi_miso_oe (spi_miso_oe),
      .i_tx_bit      (tx_bit),
      .i_tx_enable   (tx_enable),
      .o_tx_point    (tx_point),
      .o_sample_point(sample_point),
      .o_sampled_bit (sampled_bit),
      .o_bit_error   (bit_error),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_bus_idle    (bus_idle),
      .o_hs_enabled  (hs_enabled),
      .o_irq         (irq),
      .o_mode        (mode)
  );

  olive_sync_tb_bitstream #(
      .NAME("dut")
  ) u_stream (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tx_point    (tx_point),
      .i_sample_point(sample_point),
      .i_sampled_bit (sampled_bit),
      .i_bit_error   (bit_error),
      .i_can_tx      (can_tx),
      .o_tx_bit      (tx_bit),
      .o_tx_enable   (tx_enable)
  );

  olive_sync_tb_spi_master u_spi (
      .o_sclk(spi_sclk),
      .o_cs_n(spi_cs_n),
      .o_mosi(spi_mosi),
      .i_miso(spi_miso)
  );

  olive_sync_tb_transceiver u_dut_xcvr (
      .i_txd   (can_tx),
      .o_bus_tx(bus_tx[DUT_NODE]),
      .i_bus_rx(bus_rx[DUT_NODE]),
      .o_rxd   (xcvr_rxd)
  );

  olive_sync_tb_transceiver u_remote_xcvr (
      .i_txd   (remote_txd),
      .o_bus_tx(bus_tx[REMOTE_NODE]),
      .i_bus_rx(bus_rx[REMOTE_NODE]),
      .o_rxd   (remote_rxd)
  );

  olive_sync_tb_bus #(
      .NODES(NODES)
  ) u_bus (
      .i_tx  (bus_tx),
      .o_rx  (bus_rx),
      .o_line(bus_line)
  );

  olive_sync_tb_remote_node #(
      .NAME("remote")
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  olive_sync_tb_noise u_noise (.o_flip(noise_flip));

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  int watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks++;
    if (watchdog_clocks > WATCHDOG_CLOCKS) $fatal(1, "tb_top_worst_case: watchdog expired");
  end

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

  task automatic wait_quiet(input int frames);
    int waited_ns;
    waited_ns = 0;
    while (!(u_remote.engine.quiet() && u_stream.engine.quiet())) begin
      #(POLL_NS);
      waited_ns += POLL_NS;
      if (waited_ns > BIT_NS * FRAME_WAIT_BITS * frames) begin
        fail($sformatf(
             "traffic did not finish (remote %s, dut %s)",
             u_remote.engine.state.name(),
             u_stream.engine.state.name()
             ));
        return;
      end
    end
  endtask

  // Round trip of ROUND_TRIP_NS: the DUT's RXD (the delay line) takes LOOKAHEAD_NS, the DUT's
  // TXD and cable share quarters of the rest in three equal pieces (TXD, cable both ways), the
  // remote side the other quarters in four (TXD, RXD, cable both ways)
  task automatic set_split(input int share);
    real dut_piece;
    real remote_piece;
    dut_piece = SPLIT_NS * share / (QUARTERS * DUT_PIECES);
    remote_piece = SPLIT_NS * (QUARTERS - share) / (QUARTERS * REMOTE_PIECES);
    u_dut_xcvr.set_delays(dut_piece, 0.0);
    u_bus.set_cable(DUT_NODE, dut_piece);
    u_remote_xcvr.set_delays(remote_piece, remote_piece);
    u_bus.set_cable(REMOTE_NODE, remote_piece);
  endtask

  task automatic read_reg16(input logic [ADDR_W-1:0] addr, output int value);
    logic [63:0] data;
    @(negedge clk);
    u_spi.read_regs(addr, REG16_BYTES, data);
    value = int'(data[15:0]);
  endtask

  // A contest pair whose identifiers first differ late: the winner frame has the dominant bit
  function automatic void make_pair(input int kind, output can_frame winner,
                                    output can_frame loser);
    int base_id;
    int ext_id;
    int dlc_winner;
    int dlc_loser;
    base_id = $urandom_range(ID_BASE_LEGAL_MAX - 1, 0) & ~1;
    ext_id = (base_id << ID_EXT_BITS) | ($urandom_range((1 << ID_EXT_BITS) - 1, 0) & ~1);
    dlc_winner = $urandom_range(CONTEST_DLC_MAX, 0);
    dlc_loser = $urandom_range(CONTEST_DLC_MAX, 0);
    case (kind)
      // Base frames, last identifier bit
      0: begin
        winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
        loser  = make_frame(1'b0, base_id | 1, 1'b0, dlc_loser, {$urandom(), $urandom()});
      end
      // Base data frame against the remote frame of the same identifier: RTR
      1: begin
        winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
        loser  = make_frame(1'b0, base_id, 1'b1, 0, '0);
      end
      // Base data frame against an extended frame of the same base identifier: RTR against SRR
      2: begin
        winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
        loser  = make_frame(1'b1, ext_id, 1'b0, dlc_loser, {$urandom(), $urandom()});
      end
      // Base remote frame against an extended frame of the same base identifier: IDE
      3: begin
        winner = make_frame(1'b0, base_id, 1'b1, 0, '0);
        loser  = make_frame(1'b1, ext_id, 1'b0, dlc_loser, {$urandom(), $urandom()});
      end
      // Extended frames, last identifier bit
      4: begin
        winner = make_frame(1'b1, ext_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
        loser  = make_frame(1'b1, ext_id | 1, 1'b0, dlc_loser, {$urandom(), $urandom()});
      end
      // Extended data frame against the extended remote frame of the same identifier: RTR
      default: begin
        winner = make_frame(1'b1, ext_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
        loser  = make_frame(1'b1, ext_id, 1'b1, 0, '0);
      end
    endcase
  endfunction

  // First unstuffed bit where the two frames differ
  function automatic int first_difference(input can_frame first, input can_frame second);
    bit first_bits [$];
    bit second_bits[$];
    first.unstuffed_bits(first_bits);
    second.unstuffed_bits(second_bits);
    for (int i = 0; i < first_bits.size() && i < second_bits.size(); i++) begin
      if (first_bits[i] != second_bits[i]) return i;
    end
    return -1;
  endfunction

  function automatic string node_name(input bit is_dut);
    return is_dut ? "dut" : "remote";
  endfunction

  task automatic run_round(input int share, input bit dut_leads, input bit dut_wins,
                           input int kind);
    can_frame winner_frame;
    can_frame loser_frame;
    can_frame lead_frame;
    can_node_engine leader;
    can_node_engine winner;
    can_node_engine loser;
    int lost_before_winner;
    int lost_before_loser;
    int log_before;
    int expected_index;
    int waited_ns;
    int dut_errors_before;
    int stream_errors_before;
    int remote_errors_before;
    int bit_errors_before;
    int excused_before;
    round_errors = 0;
    set_split(share);
    wait_bits(GAP_BITS);
    make_pair(kind, winner_frame, loser_frame);
    expected_index = first_difference(winner_frame, loser_frame);
    lead_frame = make_frame(1'b0, LEAD_ID, 1'b0, 0, '0);
    leader = dut_leads ? u_stream.engine : u_remote.engine;
    winner = dut_wins ? u_stream.engine : u_remote.engine;
    loser = dut_wins ? u_remote.engine : u_stream.engine;
    lost_before_winner = winner.arbitration_lost;
    lost_before_loser = loser.arbitration_lost;
    log_before = bus_log.size();
    dut_errors_before = u_stream.engine.error_count;
    stream_errors_before = u_stream.errors;
    remote_errors_before = u_remote.engine.error_count;
    bit_errors_before = u_stream.bit_errors_seen;
    excused_before = u_stream.bit_errors_ack + u_stream.bit_errors_arbitration;
    leader.queue_frame(lead_frame);
    waited_ns = 0;
    while (!(leader.transmitting() && (leader.tx_pos > LEAD_START_BITS))) begin
      #(POLL_NS);
      waited_ns += POLL_NS;
      if (waited_ns > BIT_NS * FRAME_WAIT_BITS) begin
        fail("lead frame did not start");
        return;
      end
    end
    winner.queue_frame(winner_frame);
    loser.queue_frame(loser_frame);
    wait_quiet(FRAMES_PER_ROUND);
    cases++;
    if (loser.arbitration_lost != lost_before_loser + 1) begin
      fail($sformatf(
           "%s did not lose arbitration once (%0d)",
           loser.name,
           loser.arbitration_lost - lost_before_loser
           ));
    end else if ((loser.lost_at_index != expected_index) || !loser.lost_frame.equals(
            loser_frame
        )) begin
      fail($sformatf(
           "%s lost at bit %0d, expected bit %0d", loser.name, loser.lost_at_index, expected_index
           ));
    end
    if (winner.arbitration_lost != lost_before_winner) begin
      fail($sformatf("%s lost arbitration with the winning frame", winner.name));
    end
    if (bus_log.size() != log_before + FRAMES_PER_ROUND) begin
      fail($sformatf(
           "%0d frames completed, expected %0d", bus_log.size() - log_before, FRAMES_PER_ROUND));
    end else begin
      if (!bus_log.frame[log_before].equals(
              lead_frame
          ) || (bus_log.sender[log_before] != leader.name)) begin
        fail("lead frame not first");
      end
      if (!bus_log.frame[log_before+1].equals(
              winner_frame
          ) || (bus_log.sender[log_before+1] != winner.name)) begin
        fail($sformatf("winner frame %s not second", winner_frame.to_string()));
      end
      if (!bus_log.frame[log_before+2].equals(
              loser_frame
          ) || (bus_log.sender[log_before+2] != loser.name)) begin
        fail($sformatf("loser frame %s not third", loser_frame.to_string()));
      end
    end
    if (u_stream.engine.error_count != dut_errors_before) fail("errors seen by the DUT's node");
    if (u_remote.engine.error_count != remote_errors_before) fail("errors seen by the remote");
    if (u_stream.errors != stream_errors_before) fail("bit interface errors");
    if ((u_stream.bit_errors_seen - bit_errors_before)
        != (u_stream.bit_errors_ack + u_stream.bit_errors_arbitration - excused_before)) begin
      fail("bit error outside arbitration and the ACK slot");
    end
    if (round_errors != 0) begin
      $display("INFO failed round: %0.0f ppm, DUT share %0d/4, leader %s, winner %s, kind %0d",
               offset_ppm, share, node_name(dut_leads), node_name(dut_wins), kind);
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
    u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    u_dut_xcvr.set_rx_guard(CLOCK_PERIOD_NS, CLOCK_PERIOD_NS / 2.0);
    set_split(SPLIT_SHARE[0]);
    u_bus.open_trace({outdir, "/tb_top_worst_case.vcd"});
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
      for (int i = 0; i < DUT_FRAMES; i++) u_stream.engine.queue_frame(frames[i]);
      wait_quiet(DUT_FRAMES);
      read_reg16(ADDR_PHASE_ERROR_MAX_LO, phase_error_reg);
      read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, limited_reg);
      limited_total += limited_reg;
      if (phase_error_reg > phase_error_largest) phase_error_largest = phase_error_reg;
      $write("PHASE offset_ppm=%0.0f rounds=%0d errors=%0d ", offset_ppm, ROUNDS_PER_PHASE,
             errors - errors_before);
      $display("PHASE_ERROR_MAX=%0d clocks RESYNC_LIMITED_COUNT=%0d noise_pulses=%0d",
               phase_error_reg, limited_reg, noise_pulses);
    end
    noise_on = 1'b0;
    check_delivery("remote to dut", u_remote.engine.sent, u_stream.engine.received);
    check_delivery("dut to remote", u_stream.engine.sent, u_remote.engine.received);
    cases += u_stream.engine.bits_sampled + u_stream.checks;
    if (u_stream.bit_errors_seen != u_stream.bit_errors_ack + u_stream.bit_errors_arbitration) begin
      errors++;
      $display(
          "ERROR %0d bit errors outside arbitration and the ACK slot of own frames",
          u_stream.bit_errors_seen - u_stream.bit_errors_ack - u_stream.bit_errors_arbitration);
    end
    if (noise_pulses == 0) begin
      errors++;
      $display("ERROR no noise pulse injected");
    end
    u_bus.close_trace();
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
  a_can_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(can_tx))
  else $error("o_can_tx unknown");

  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) mode == MODE_NORMAL)
  else $error("o_mode %0d, the mode is never changed here", mode);

  a_sampled_known :
  assert property (@(posedge clk) disable iff (!rst_n) sample_point |-> !$isunknown(sampled_bit))
  else $error("o_sampled_bit unknown at a sample point");

endmodule
