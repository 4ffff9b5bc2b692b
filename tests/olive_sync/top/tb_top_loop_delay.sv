// Target test: no arbitration disagreement for a round-trip loop delay of up to 1.0 us. The node
// behind olive_sync (the bit-stream model) and a remote node contend with identifiers that differ
// late in the arbitration field, each winning and losing, for delays 0 to 1000 ns in 50 ns steps.
// Every round also checks the own loop-delay registers and the late flag over SPI; past the target
// the sweep goes on to the first disagreement, which is reported as the margin.
`timescale 1ns / 1ps
module tb_top_loop_delay;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int NODES = 2;
  localparam int DUT_NODE = 0;
  localparam int REMOTE_NODE = 1;
  localparam int DELAY_STEP_NS = 50;
  localparam int DELAY_MAX_NS = 1000;
  localparam int DELAY_TARGET_NS = 1000;
  localparam int DELAY_STEPS = DELAY_MAX_NS / DELAY_STEP_NS + 1;
  // Leader (who sent the frame before the contest) x winner
  localparam int ROUNDS_PER_DELAY = 4;
  localparam int PAIR_KINDS = 6;
  // Share of the loop delay on the DUT side, in quarters, rotated over the rounds
  localparam int SPLITS = 3;
  localparam int SPLIT_SHARE[SPLITS] = '{2, 1, 3};
  localparam int QUARTERS = 4;
  localparam int LEAD_ID = 'h7E0;
  localparam int CONTEST_DLC_MAX = 2;
  localparam int GAP_BITS = 2;
  localparam int LEAD_START_BITS = 20;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int FRAMES_PER_ROUND = 3;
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

  // Bus side
  logic remote_txd;
  logic remote_rxd;
  logic [NODES-1:0] bus_tx;
  logic [NODES-1:0] bus_rx;
  logic bus_line;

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

  olive_sync_tb_transceiver u_dut_xcvr (
      .i_txd   (can_tx),
      .o_bus_tx(bus_tx[DUT_NODE]),
      .i_bus_rx(bus_rx[DUT_NODE]),
      .o_rxd   (can_rx)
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

  olive_sync_tb_spi_master u_spi (
      .o_sclk(spi_sclk),
      .o_cs_n(spi_cs_n),
      .o_mosi(spi_mosi),
      .i_miso(spi_miso)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  int watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks++;
    if (watchdog_clocks > WATCHDOG_CLOCKS) $fatal(1, "tb_top_loop_delay: watchdog expired");
  end

  can_trace_log bus_log;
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

  // Round-trip loop delay T: from a TXD edge of one node to the RXD of the other and back, that
  // is t_txd(DUT) + t_rxd(DUT) + t_txd(remote) + t_rxd(remote) + 2 x (cable(DUT) + cable(remote)),
  // each cable running from its node to the wired-AND junction. The nodes' own latencies (the
  // DUT's synchronizer, filter and output flop; the remote's clock) come on top. T is split with
  // share quarters on the DUT side: its TXD, RXD and cable each take share x T / 16, the remote
  // side the rest in the same way.
  task automatic set_loop_delay(input int loop_ns, input int share);
    real dut_part;
    real remote_part;
    dut_part = real'(loop_ns) * share / (QUARTERS * QUARTERS);
    remote_part = real'(loop_ns) * (QUARTERS - share) / (QUARTERS * QUARTERS);
    u_dut_xcvr.set_delays(dut_part, dut_part);
    u_remote_xcvr.set_delays(remote_part, remote_part);
    u_bus.set_cable(DUT_NODE, dut_part);
    u_bus.set_cable(REMOTE_NODE, remote_part);
    own_loop_ps = longint'(loop_ns) * PS_PER_NS * share / QUARTERS;
  endtask

  // The same split with the DUT's own loop and the remote's given directly, each cut in four
  task automatic set_own_loops(input longint dut_own_ps, input int remote_own_ns);
    real dut_part;
    real remote_part;
    dut_part = real'(dut_own_ps) / (PS_PER_NS * QUARTERS);
    remote_part = real'(remote_own_ns) / QUARTERS;
    u_dut_xcvr.set_delays(dut_part, dut_part);
    u_remote_xcvr.set_delays(remote_part, remote_part);
    u_bus.set_cable(DUT_NODE, dut_part);
    u_bus.set_cable(REMOTE_NODE, remote_part);
    own_loop_ps = dut_own_ps;
  endtask

  // SPI pins change on falling clock edges only, away from the sampling edge
  task automatic spi_write(input logic [ADDR_W-1:0] addr, input logic [7:0] value);
    @(negedge clk);
    u_spi.write_regs(addr, 1, {56'h0, value});
  endtask

  task automatic spi_read(input logic [ADDR_W-1:0] addr, input int num_bytes,
                          output logic [63:0] data);
    @(negedge clk);
    u_spi.read_regs(addr, num_bytes, data);
  endtask

  // Before a round on a quiet bus: statistics and the late flag start from zero
  task automatic clear_loop_records();
    spi_write(ADDR_CONTROL, CLEAR_COUNTERS_VALUE);
    spi_write(ADDR_FLAGS2, LOOP_LATE_MASK);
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
    spi_read(ADDR_LOOP_DELAY_LAST_LO, LOOP_REG_BYTES, data);
    last_clocks = int'(data[15:0]);
    max_clocks  = int'(data[31:16]);
    spi_read(ADDR_FLAGS2, 1, data);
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

  // One contest: the leader sends a frame, during which both queue their contest frames; both
  // start at the first bit of bus idle after it, the other node late by the loop delay
  task automatic run_round(input int loop_ns, input int share, input bit dut_leads,
                           input bit dut_wins, input int kind);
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
    // Share 0: the delays were set by set_own_loops before the round
    if (share > 0) set_loop_delay(loop_ns, share);
    clear_loop_records();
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
      $display("INFO failed round: loop %0d ns, DUT share %0d/4, leader %s, winner %s, kind %0d",
               loop_ns, share, node_name(dut_leads), node_name(dut_wins), kind);
    end else begin
      check_loop_records($sformatf(
                         "loop %0d ns, DUT share %0d/4, leader %s, winner %s",
                         loop_ns,
                         share,
                         node_name(
                             dut_leads
                         ),
                         node_name(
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
    u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    u_dut_xcvr.set_rx_guard(CLOCK_PERIOD_NS, CLOCK_PERIOD_NS / 2.0);
    u_bus.open_trace({outdir, "/tb_top_loop_delay.vcd"});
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
    target_joins  = u_stream.engine.joined_starts + u_remote.engine.joined_starts;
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
    check_delivery("remote to dut", u_remote.engine.sent, u_stream.engine.received);
    check_delivery("dut to remote", u_stream.engine.sent, u_remote.engine.received);
    u_bus.close_trace();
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
    u_stream.engine.report_errors = 1'b0;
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
  a_can_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(can_tx))
  else $error("o_can_tx unknown");

  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) mode == MODE_NORMAL)
  else $error("o_mode %0d, the mode is never changed here", mode);

  a_bit_error_transmitting :
  assert property (@(posedge clk) disable iff (!rst_n) bit_error |-> sample_point)
  else $error("o_bit_error outside a sample point");

endmodule
