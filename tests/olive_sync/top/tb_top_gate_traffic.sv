// Traffic at the pins only, so that the same bench runs on the RTL and on the synthesized netlist:
// a non-default timing set and the mode written over SPI and committed at bus idle, one frame sent
// through the bit-stream model with its transceiver echo, one frame received from a remote node at
// the new timing. Sampled bits, bit errors, synchronization and the loop-delay registers are
// checked against the specification.
`timescale 1ns / 1ps
module tb_top_gate_traffic;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;

  // The new set changes all five fields and the sample clock but keeps the 2 us bit of the default
  // set, so that the bus trace is decoded at the one nominal bit rate the decoder check uses
  localparam int NEW_PRESCALER = 4;
  localparam int NEW_PROP_SEG = 9;
  localparam int NEW_PHASE_SEG1 = 6;
  localparam int NEW_PHASE_SEG2 = 4;
  localparam int NEW_SJW = 2;
  localparam logic [7:0] NEW_MODE = 8'(MODE_NORMAL);
  localparam logic [7:0] NEW_SAM = 8'h00;
  localparam int SHADOW_BYTES = 7;
  localparam int ACTIVE_BYTES = 7;

  localparam int DEFAULT_SP_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1)
                                     * DEFAULT_PRESCALER;
  localparam int DEFAULT_BIT_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                                       + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;
  localparam int NEW_SP_CLOCKS = (SYNC_SEG_TQ + NEW_PROP_SEG + NEW_PHASE_SEG1) * NEW_PRESCALER;
  localparam int NEW_BIT_CLOCKS = (SYNC_SEG_TQ + NEW_PROP_SEG + NEW_PHASE_SEG1 + NEW_PHASE_SEG2)
                                  * NEW_PRESCALER;
  localparam int NEW_SJW_CLOCKS = NEW_SJW * NEW_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * NEW_BIT_CLOCKS;


  // The DUT's own loop is its TXD, its cable both ways and its RXD, each one stage. The pins
  // change on clock edges and 340 ns is not a whole number of clocks, so no echo meets an edge.
  localparam int DUT_STAGE_PS = 85_000;
  localparam int PS_PER_NS = 1000;
  localparam real DUT_STAGE_NS = real'(DUT_STAGE_PS) / PS_PER_NS;
  localparam int LOOP_STAGES = 4;
  localparam int CLOCK_PS = 25_000;
  localparam int OWN_LOOP_PS = LOOP_STAGES * DUT_STAGE_PS;
  // Loop-delay measurement: the register reads floor(L / 25 ns); the count in the echo's edge
  // clock is that plus S + P + 1, from the first dominant clock of the pin at position 2
  localparam int EXPECTED_LOOP_CLOCKS = OWN_LOOP_PS / CLOCK_PS;
  localparam int LOOP_LATENCY_CLOCKS = NEW_PRESCALER + SYNC_STAGES + 1;
  localparam int PIN_DOMINANT_POSITION = 2;
  localparam int OWN_LOOP_BUDGET_CLOCKS = NEW_PROP_SEG * NEW_PRESCALER - SYNC_STAGES - 3;
  // The own echo of a dominant bit is an eligible late edge at this position, ignored by the
  // transmitter rule but recorded as a phase error
  localparam int ECHO_EDGE_POSITION = PIN_DOMINANT_POSITION + EXPECTED_LOOP_CLOCKS
                                      + LOOP_LATENCY_CLOCKS;
  // In the frame received, the remote's own loop (100 ns) and a small clock offset keep every
  // remote edge well within SJW x P (200 ns): no resync there may be limited
  localparam real REMOTE_STAGE_NS = 25.0;
  localparam real REMOTE_PPM = 1000.0;

  localparam int RESET_CLOCKS = 4;
  // The SPI slave takes a frame only after it has seen CS_n high for three clocks after reset
  localparam int SPI_AFTER_RESET_CLOCKS = 8;
  // Sample points logged after bus idle, to see the first bits of the new timing
  localparam int SAMPLES_AFTER_IDLE = 3;
  localparam int IDLE_WAIT_BITS = 20;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int POLL_NS = 100;
  localparam int IRQ_SETTLE_CLOCKS = 4;
  localparam int WATCHDOG_CLOCKS = 200_000;
  localparam logic [7:0] FLAGS_CLEAR_ALL = 8'h7F;
  // STATUS without the segment field, which moves with the bit
  localparam logic [7:0] STATUS_LEVEL_MASK = 8'h3F;
  localparam logic [7:0] STATUS_COMMITTED = (8'h01 << STATUS_BUS_IDLE)
      | (8'h01 << STATUS_HS_ENABLED) | (8'h01 << STATUS_SHADOW_VALID);
  localparam int FRAMES = 2;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side
  logic remote_txd;
  logic remote_rxd;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_gate_traffic"),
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

  // The remote node is configured with the new set from the start; it is silent until the DUT
  // has committed it
  olive_sync_tb_remote_node #(
      .NAME("remote"),
      .PRESCALER(NEW_PRESCALER),
      .PROP_SEG(NEW_PROP_SEG),
      .PHASE_SEG1(NEW_PHASE_SEG1),
      .PHASE_SEG2(NEW_PHASE_SEG2),
      .SJW(NEW_SJW)
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  // Pin monitor. It samples on the falling clock edge, half a clock away from every output change;
  // the test thread reads its results after a rising edge.
  int clocks_since_tx_point;
  bit timing_log_on;
  int sp_log[$];
  bit idle_log[$];
  int bit_log[$];
  bit capture_on;
  bit samples[$];
  // Per falling edge at i_can_rx: the edge clock it gives by the receive latency, S + P clocks
  // after the first rising edge that samples it, at a position counted from o_tx_point (position
  // 1, valid in bits that start at their transmit point), and whether o_can_tx was dominant
  logic rx_at_edge;
  logic rx_at_previous_edge;
  int fall_edge_clock[$];
  bit fall_own[$];
  int hard_sync_strobes;
  int resync_strobes;
  int bit_error_strobes;
  int irq_high_clocks;

  initial begin
    timing_log_on = 1'b0;
    capture_on = 1'b0;
    hard_sync_strobes = 0;
    resync_strobes = 0;
    bit_error_strobes = 0;
    irq_high_clocks = 0;
    clocks_since_tx_point = -1;
    rx_at_edge = RECESSIVE;
    rx_at_previous_edge = RECESSIVE;
  end

  // The level the DUT's first synchronizer flop takes; the transceiver keeps i_can_rx away from
  // the clock edges, so this is no race
  always @(posedge clk) rx_at_edge = can_rx;

  always @(negedge clk) begin
    if (!rst_n) begin
      clocks_since_tx_point = -1;
    end else begin
      if (clocks_since_tx_point >= 0) clocks_since_tx_point++;
      if (u_harness.tx_point) begin
        if (timing_log_on && (clocks_since_tx_point > 0)) bit_log.push_back(clocks_since_tx_point);
        clocks_since_tx_point = 0;
      end
      if (u_harness.sample_point) begin
        if (timing_log_on) begin
          sp_log.push_back(clocks_since_tx_point);
          idle_log.push_back(u_harness.bus_idle);
        end
        if (capture_on) samples.push_back(u_harness.sampled_bit);
      end
      if (capture_on && (rx_at_previous_edge == RECESSIVE) && (rx_at_edge == DOMINANT)) begin
        fall_edge_clock.push_back(clocks_since_tx_point + 1 + SYNC_STAGES + NEW_PRESCALER);
        fall_own.push_back(u_harness.can_tx == DOMINANT);
      end
      rx_at_previous_edge = rx_at_edge;
      if (u_harness.hard_sync) hard_sync_strobes++;
      if (u_harness.resync) resync_strobes++;
      if (u_harness.bit_error) bit_error_strobes++;
      if (u_harness.irq) irq_high_clocks++;
    end
  end

  can_trace_log bus_log;
  int seed;
  string outdir;
  int errors;
  int cases;
  int bits_checked;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  task automatic check_value(input string what, input longint got, input longint expected);
    cases++;
    if (got != expected) fail($sformatf("%s: read %0d, expected %0d", what, got, expected));
  endtask

  function automatic int byte_at(input logic [63:0] data, input logic [ADDR_W-1:0] first,
                                 input logic [ADDR_W-1:0] addr);
    return int'(data[8*(addr-first)+:8]);
  endfunction

  function automatic int word_at(input logic [63:0] data, input logic [ADDR_W-1:0] first,
                                 input logic [ADDR_W-1:0] addr_lo);
    return int'(data[8*(addr_lo-first)+:16]);
  endfunction

  // Statistics and flags, read on a quiet bus
  typedef struct {
    int bit_error_count;
    int resync_limited_count;
    int spi_drop_count;
    int config_refused_count;
    int phase_error_last;
    int phase_error_max;
    int phase_error_late_max;
    int resync_count;
    int hard_sync_count;
    int loop_delay_last;
    int loop_delay_max;
    int flags;
    int flags2;
  } stats_t;

  task automatic read_stats(output stats_t stats);
    logic [63:0] data;
    u_harness.spi_read(ADDR_BIT_ERROR_COUNT_LO, 8, data);
    stats.bit_error_count = word_at(data, ADDR_BIT_ERROR_COUNT_LO, ADDR_BIT_ERROR_COUNT_LO);
    stats.resync_limited_count =
        word_at(data, ADDR_BIT_ERROR_COUNT_LO, ADDR_RESYNC_LIMITED_COUNT_LO);
    stats.spi_drop_count = byte_at(data, ADDR_BIT_ERROR_COUNT_LO, ADDR_SPI_DROP_COUNT);
    stats.config_refused_count = byte_at(data, ADDR_BIT_ERROR_COUNT_LO, ADDR_CONFIG_REFUSED_COUNT);
    stats.phase_error_last =
        int'($signed(16'(word_at(data, ADDR_BIT_ERROR_COUNT_LO, ADDR_PHASE_ERROR_LAST_LO))));
    u_harness.spi_read(ADDR_PHASE_ERROR_MAX_LO, 8, data);
    stats.phase_error_max = word_at(data, ADDR_PHASE_ERROR_MAX_LO, ADDR_PHASE_ERROR_MAX_LO);
    stats.phase_error_late_max =
        int'($signed(16'(word_at(data, ADDR_PHASE_ERROR_MAX_LO, ADDR_PHASE_ERROR_LATE_MAX_LO))));
    stats.resync_count = word_at(data, ADDR_PHASE_ERROR_MAX_LO, ADDR_RESYNC_COUNT_LO);
    u_harness.spi_read(ADDR_HARD_SYNC_COUNT_LO, 6, data);
    stats.hard_sync_count = word_at(data, ADDR_HARD_SYNC_COUNT_LO, ADDR_HARD_SYNC_COUNT_LO);
    stats.loop_delay_last = word_at(data, ADDR_HARD_SYNC_COUNT_LO, ADDR_LOOP_DELAY_LAST_LO);
    stats.loop_delay_max  = word_at(data, ADDR_HARD_SYNC_COUNT_LO, ADDR_LOOP_DELAY_MAX_LO);
    u_harness.spi_read(ADDR_FLAGS, 1, data);
    stats.flags = int'(data[7:0]);
    u_harness.spi_read(ADDR_FLAGS2, 1, data);
    stats.flags2 = int'(data[7:0]);
  endtask

  // Cumulative since reset: one hard sync per frame, one bit error in the ACK slot of the own
  // frame (the bit-stream layer's to mask), every loop record the DUT's own echo. The phase-error
  // values expected come from the edges measured at the pins.
  task automatic check_stats(input string where, input int frames_done, input int limited,
                             input int last_error, input int largest_error);
    stats_t stats;
    int resyncs_at_pins;
    int hard_syncs_at_pins;
    read_stats(stats);
    @(posedge clk);
    resyncs_at_pins = resync_strobes;
    hard_syncs_at_pins = hard_sync_strobes;
    check_value({where, ": HARD_SYNC_COUNT"}, stats.hard_sync_count, frames_done);
    check_value({where, ": o_hard_sync strobes"}, hard_syncs_at_pins, frames_done);
    check_value({where, ": RESYNC_COUNT against o_resync strobes"}, stats.resync_count,
                resyncs_at_pins);
    check_value({where, ": RESYNC_LIMITED_COUNT"}, stats.resync_limited_count, limited);
    check_value({where, ": BIT_ERROR_COUNT"}, stats.bit_error_count, 1);
    check_value({where, ": SPI_DROP_COUNT"}, stats.spi_drop_count, 0);
    check_value({where, ": CONFIG_REFUSED_COUNT"}, stats.config_refused_count, 0);
    check_value({where, ": LOOP_DELAY_LAST"}, stats.loop_delay_last, EXPECTED_LOOP_CLOCKS);
    check_value({where, ": LOOP_DELAY_MAX"}, stats.loop_delay_max, EXPECTED_LOOP_CLOCKS);
    check_value({where, ": PHASE_ERROR_LAST"}, stats.phase_error_last, last_error);
    check_value({where, ": PHASE_ERROR_LATE_MAX"}, stats.phase_error_late_max, largest_error);
    check_value({where, ": PHASE_ERROR_MAX"}, stats.phase_error_max, largest_error);
    check_value({where, ": FLAGS"}, stats.flags,
                (1 << FLAG_BIT_ERROR) | ((limited > 0) ? (1 << FLAG_RESYNC_LIMITED) : 0));
    check_value({where, ": FLAGS2"}, stats.flags2, 0);
    $display("STATS %s hard_syncs=%0d resyncs=%0d loop_delay=%0d/%0d clocks phase_max=%0d", where,
             stats.hard_sync_count, stats.resync_count, stats.loop_delay_last,
             stats.loop_delay_max, stats.phase_error_max);
  endtask

  // Reset, the SPI write of the new set, and its commit at the first bit end on an idle bus
  task automatic configure();
    logic [63:0] data;
    int idle_index;
    int waited_ns;
    rst_n = 1'b0;
    timing_log_on = 1'b1;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SPI_AFTER_RESET_CLOCKS) @(posedge clk);
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, SHADOW_BYTES, {
                        8'h00,
                        NEW_SAM,
                        NEW_MODE,
                        8'(NEW_SJW),
                        8'(NEW_PHASE_SEG2),
                        8'(NEW_PHASE_SEG1),
                        8'(NEW_PROP_SEG),
                        8'(NEW_PRESCALER)
                        });
    // Before bus idle the write waits: pending, and valid since the set is legal
    u_harness.spi_read(ADDR_STATUS, 1, data);
    cases++;
    if (data[STATUS_BUS_IDLE]) begin
      fail("bus idle before the shadow write could be seen pending");
    end else if (!data[STATUS_SHADOW_PENDING] || !data[STATUS_SHADOW_VALID]) begin
      fail($sformatf("STATUS 0x%02x after the shadow write, expected pending and valid", data[7:0]
           ));
    end
    waited_ns  = 0;
    idle_index = -1;
    while ((idle_index < 0) || (sp_log.size() <= idle_index + SAMPLES_AFTER_IDLE)) begin
      #(POLL_NS);
      @(posedge clk);
      waited_ns += POLL_NS;
      if (idle_index < 0) begin
        foreach (idle_log[i]) begin
          if (idle_log[i] && (idle_index < 0)) idle_index = i;
        end
      end
      if (waited_ns > BIT_NS * IDLE_WAIT_BITS) begin
        fail("no bus idle after reset");
        return;
      end
    end
    timing_log_on = 1'b0;
    // Eleven recessive sample values after reset make bus idle; the bit of the eleventh runs to
    // its end in the old timing and the next bit is the first in the new one
    check_value("sample points up to bus idle", idle_index + 1, BUS_IDLE_BITS);
    foreach (sp_log[i]) begin
      check_value($sformatf("transmit to sample point, bit %0d", i), sp_log[i],
                  (i <= idle_index) ? DEFAULT_SP_CLOCKS : NEW_SP_CLOCKS);
    end
    foreach (bit_log[i]) begin
      check_value($sformatf("bit length, bit %0d", i), bit_log[i],
                  (i <= idle_index) ? DEFAULT_BIT_CLOCKS : NEW_BIT_CLOCKS);
    end
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, ACTIVE_BYTES, data);
    check_value("ACTIVE_PRESCALER", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_PRESCALER),
                NEW_PRESCALER);
    check_value("ACTIVE_PROP_SEG", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_PROP_SEG),
                NEW_PROP_SEG);
    check_value("ACTIVE_PHASE_SEG1", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_PHASE_SEG1),
                NEW_PHASE_SEG1);
    check_value("ACTIVE_PHASE_SEG2", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_PHASE_SEG2),
                NEW_PHASE_SEG2);
    check_value("ACTIVE_SJW", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_SJW), NEW_SJW);
    check_value("ACTIVE_MODE", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_MODE), NEW_MODE);
    check_value("ACTIVE_SAM", byte_at(data, ADDR_ACTIVE_PRESCALER, ADDR_ACTIVE_SAM), NEW_SAM);
    u_harness.spi_read(ADDR_FLAGS, 1, data);
    check_value("FLAGS after the commit", data[7:0], 1 << FLAG_CONFIG_COMMITTED);
    u_harness.spi_read(ADDR_STATUS, 1, data);
    check_value("STATUS after the commit", data[7:0] & STATUS_LEVEL_MASK, STATUS_COMMITTED);
    u_harness.spi_read(ADDR_STATUS2, 1, data);
    check_value("STATUS2 after the commit", data[7:0], {5'b0, NEW_MODE[1:0], 1'b0});
    u_harness.spi_read(ADDR_ID, 2, data);
    check_value("ID", byte_at(data, ADDR_ID, ADDR_ID), ID_VALUE);
    check_value("VERSION", byte_at(data, ADDR_ID, ADDR_VERSION), VERSION_VALUE);
    // o_irq follows the committed flag once its mask bit is set, and falls when it is cleared
    @(posedge clk);
    check_value("o_irq clocks with every mask bit clear", irq_high_clocks, 0);
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'(8'h01 << FLAG_CONFIG_COMMITTED));
    repeat (IRQ_SETTLE_CLOCKS) @(negedge clk);
    check_value("o_irq with CONFIG_COMMITTED set and masked in", u_harness.irq, 1);
    u_harness.spi_write(ADDR_FLAGS, 1, 64'(FLAGS_CLEAR_ALL));
    repeat (IRQ_SETTLE_CLOCKS) @(negedge clk);
    check_value("o_irq after clearing the flags", u_harness.irq, 0);
    u_harness.spi_read(ADDR_FLAGS, 1, data);
    check_value("FLAGS after clearing", data[7:0], 0);
    @(posedge clk);
    irq_high_clocks = 0;
  endtask

  // Bits the DUT must sample from SOF to the last EOF bit: the stuffed frame, the delimiters and
  // an acknowledged ACK slot
  function automatic void frame_line_bits(input can_frame frame, ref bit line_bits[$]);
    bit unstuffed[$];
    bit is_stuff[$];
    int source_index[$];
    frame.unstuffed_bits(unstuffed);
    stuff_bits(unstuffed, line_bits, is_stuff, source_index);
    line_bits.push_back(REC);  // CRC delimiter
    line_bits.push_back(DOM);  // ACK slot
    line_bits.push_back(REC);  // ACK delimiter
    repeat (EOF_BITS) line_bits.push_back(REC);
  endfunction

  task automatic check_samples(input string what, input can_frame frame);
    bit expected[$];
    int sof_index;
    int mismatches;
    frame_line_bits(frame, expected);
    sof_index = -1;
    foreach (samples[i]) begin
      if ((samples[i] == DOM) && (sof_index < 0)) sof_index = i;
    end
    cases++;
    if (sof_index < 0) begin
      fail({what, ": no dominant bit sampled"});
      return;
    end
    if (samples.size() < sof_index + expected.size() + INTERMISSION_BITS) begin
      fail($sformatf(
           "%s: %0d bits sampled from SOF, expected %0d and the intermission",
           what,
           samples.size() - sof_index,
           expected.size()
           ));
      return;
    end
    mismatches = 0;
    foreach (expected[i]) begin
      if (samples[sof_index+i] != expected[i]) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf(
               "%s: bit %0d after SOF sampled %0d, sent %0d",
               what,
               i,
               samples[sof_index+i],
               expected[i]
               ));
        end
      end
    end
    for (int i = sof_index + expected.size(); i < samples.size(); i++) begin
      if (samples[i] != REC) begin
        mismatches++;
        fail($sformatf("%s: dominant bit %0d after the end of frame", what, i - sof_index));
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d sampled bits differ in all", what, mismatches));
    bits_checked += expected.size();
  endtask

  task automatic wait_quiet(input string what);
    int waited_ns;
    waited_ns = 0;
    while (!(u_remote.engine.quiet() && u_harness.u_stream.engine.quiet())) begin
      #(POLL_NS);
      waited_ns += POLL_NS;
      if (waited_ns > BIT_NS * FRAME_WAIT_BITS) begin
        fail($sformatf(
             "%s did not finish (remote %s, dut %s)",
             what,
             u_remote.engine.state.name(),
             u_harness.u_stream.engine.state.name()
             ));
        return;
      end
    end
  endtask

  // One frame on a quiet bus, sent by the DUT's bit-stream model or by the remote node
  task automatic run_frame(input bit dut_sends, input can_frame frame, output int hard_syncs);
    string what;
    can_node_engine sender;
    can_node_engine receiver;
    int hard_syncs_before;
    int bit_errors_before;
    int ack_errors_before;
    int expected_bit_errors;
    what = dut_sends ? "frame sent" : "frame received";
    sender = dut_sends ? u_harness.u_stream.engine : u_remote.engine;
    receiver = dut_sends ? u_remote.engine : u_harness.u_stream.engine;
    @(posedge clk);
    samples.delete();
    fall_edge_clock.delete();
    fall_own.delete();
    capture_on = 1'b1;
    hard_syncs_before = hard_sync_strobes;
    bit_errors_before = bit_error_strobes;
    ack_errors_before = u_harness.u_stream.bit_errors_ack;
    sender.queue_frame(frame);
    wait_quiet(what);
    @(posedge clk);
    capture_on = 1'b0;
    hard_syncs = hard_sync_strobes - hard_syncs_before;
    check_samples(what, frame);
    check_value({what, ": o_hard_sync strobes in the frame"}, hard_syncs, 1);
    // The own frame's ACK slot is the one bit error: sent recessive, acknowledged dominant
    expected_bit_errors = dut_sends ? 1 : 0;
    check_value({what, ": o_bit_error strobes"}, bit_error_strobes - bit_errors_before,
                expected_bit_errors);
    check_value({what, ": bit errors in the ACK slot"},
                u_harness.u_stream.bit_errors_ack - ack_errors_before, expected_bit_errors);
    cases++;
    if ((sender.sent.size() != 1) || !sender.sent[0].equals(frame)) begin
      fail($sformatf("%s: %s did not complete %s", what, sender.name, frame.to_string()));
    end
    cases++;
    if ((receiver.received.size() != 1) || !receiver.received[0].equals(frame)) begin
      fail($sformatf("%s: %s did not receive %s", what, receiver.name, frame.to_string()));
    end
    check_value({what, ": errors seen by the DUT's node"}, u_harness.u_stream.engine.error_count,
                0);
    check_value({what, ": errors seen by the remote"}, u_remote.engine.error_count, 0);
    check_value({what, ": bit interface errors"}, u_harness.u_stream.errors, 0);
    check_value({what, ": o_irq clocks"}, irq_high_clocks, 0);
  endtask

  initial begin
    can_frame sent_frame;
    can_frame received_frame;
    int hard_syncs_tx;
    int hard_syncs_rx;
    int ack_edge_clock;
    int own_echoes;
    int largest_error;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    bits_checked = 0;
    if (!timing_params_legal(
            NEW_PRESCALER, NEW_PROP_SEG, NEW_PHASE_SEG1, NEW_PHASE_SEG2, NEW_SJW
        )) begin
      $fatal(1, "tb_top_gate_traffic: the new timing set is not legal");
    end
    // FLAGS2 must stay clear: the own loop is within the own-loop budget
    if (EXPECTED_LOOP_CLOCKS >= OWN_LOOP_BUDGET_CLOCKS) begin
      $fatal(1, "tb_top_gate_traffic: the own loop is past the end of PROP_SEG");
    end
    if (REMOTE_STAGE_NS * LOOP_STAGES > CLOCK_PERIOD_NS * NEW_SJW_CLOCKS / 2.0) begin
      $fatal(1, "tb_top_gate_traffic: the remote's own loop is over half of SJW x P");
    end
    rst_n   = 1'b0;
    bus_log = new();
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    u_harness.set_dut_delays(DUT_STAGE_NS, DUT_STAGE_NS);
    u_harness.set_dut_cable(DUT_STAGE_NS);
    u_harness.set_remote_delays(0, REMOTE_STAGE_NS, REMOTE_STAGE_NS);
    u_harness.set_remote_cable(0, REMOTE_STAGE_NS);
    u_harness.guard_dut_rxd();
    u_remote.set_ppm(REMOTE_PPM);
    u_harness.open_trace({outdir, "/tb_top_gate_traffic.vcd"});
    sent_frame = random_frame(1'b1);
    received_frame = random_frame(1'b1);

    configure();
    run_frame(1'b1, sent_frame, hard_syncs_tx);
    // In its own frame the DUT sees its echoes and one edge of the remote, the ACK. That edge
    // comes after the whole round trip, far beyond SJW x P: a limited resync.
    ack_edge_clock = -1;
    own_echoes = 0;
    foreach (fall_edge_clock[i]) begin
      if (fall_own[i]) begin
        own_echoes++;
        check_value($sformatf("frame sent: own echo %0d edge clock at the pins", i),
                    fall_edge_clock[i], ECHO_EDGE_POSITION);
      end else begin
        check_value("frame sent: edges of the remote", ack_edge_clock, -1);
        ack_edge_clock = fall_edge_clock[i];
      end
    end
    cases++;
    if ((ack_edge_clock <= NEW_SJW_CLOCKS) || (own_echoes == 0)) begin
      fail($sformatf("frame sent: ACK edge clock %0d, %0d own echoes", ack_edge_clock, own_echoes));
    end
    largest_error = (ack_edge_clock > ECHO_EDGE_POSITION) ? ack_edge_clock : ECHO_EDGE_POSITION;
    check_stats("after the frame sent", 1, 1, ack_edge_clock, largest_error);
    run_frame(1'b0, received_frame, hard_syncs_rx);
    // The last edge of a received frame is the echo of the DUT's own acknowledge
    cases++;
    if ((fall_own.size() == 0) || !fall_own[fall_own.size()-1]) begin
      fail("frame received: the last edge is not the echo of the acknowledge");
    end else begin
      check_value("frame received: ACK echo edge clock at the pins",
                  fall_edge_clock[fall_edge_clock.size()-1], ECHO_EDGE_POSITION);
    end
    check_stats("after the frame received", 2, 1, ECHO_EDGE_POSITION, largest_error);

    u_harness.close_trace();
    if (!bus_log.write({outdir, "/tb_top_gate_traffic.frames"})) begin
      errors++;
      $display("ERROR cannot write the frames file");
    end
    check_value("frames on the bus", bus_log.size(), FRAMES);
    $write("FIGURE tb_top_gate_traffic timing=%0d/%0d/%0d/%0d/%0d sp=%0d clocks bit=%0d clocks ",
           NEW_PRESCALER, NEW_PROP_SEG, NEW_PHASE_SEG1, NEW_PHASE_SEG2, NEW_SJW, NEW_SP_CLOCKS,
           NEW_BIT_CLOCKS);
    $write("frames=%0d sampled_bits_checked=%0d loop_delay=%0d clocks (own loop %0d ns) ",
           bus_log.size(), bits_checked, EXPECTED_LOOP_CLOCKS, OWN_LOOP_PS / PS_PER_NS);
    $write("hard_syncs=%0d resyncs=%0d bit_errors=%0d (ACK slot) ", hard_syncs_tx + hard_syncs_rx,
           resync_strobes, bit_error_strobes);
    $display("echo_edge_clock=%0d ack_edge_clock=%0d (limited, SJW x P %0d)", ECHO_EDGE_POSITION,
             ack_edge_clock, NEW_SJW_CLOCKS);
    $display("RESULT tb_top_gate_traffic cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_gate_traffic failed");
  end

  // Assertions
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        u_harness.can_tx,
        u_harness.tx_point,
        u_harness.sample_point,
        u_harness.sampled_bit,
        u_harness.bit_error,
        u_harness.hard_sync,
        u_harness.resync,
        u_harness.irq,
        u_harness.mode
      }
  ))
  else $error("an output is unknown");

  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.mode == MODE_NORMAL)
  else $error("o_mode %0d, only NORMAL is committed here", u_harness.mode);

  a_hard_sync_resync_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
