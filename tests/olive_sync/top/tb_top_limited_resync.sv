// Limited resynchronization at +1 % and -1 % remote bit rate: the remote's own loop delay (it
// restarts its SOF bit on its own echo) makes the first resync edge after every SOF later than
// SJW x P, so the SJW-limited correction runs. No sampling error is allowed; every limited resync
// seen at the pins is counted and compared with RESYNC_LIMITED_COUNT and the predicted edges.
`timescale 1ns / 1ps
module tb_top_limited_resync;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                               + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;
  localparam int SJW_CLOCKS = DEFAULT_SJW * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int PHASES = 2;
  localparam real OFFSET_PPM[PHASES] = '{10000.0, -10000.0};
  localparam real PPM = 1.0e-6;
  localparam int RANDOM_FRAMES = 16;
  localparam int DUT_FRAMES = 3;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int WATCHDOG_CLOCKS = 5_000_000;
  // Remote's own loop (TXD, its cable both ways, RXD), drawn per phase: the first edge after its
  // SOF then comes at least 650 - 12 x 20 ns = 410 ns late, beyond SJW x P = 375 ns; the DUT side
  // stays short
  localparam int REMOTE_LOOP_MIN_NS = 650;
  localparam int REMOTE_LOOP_MAX_NS = 850;
  localparam real DUT_TXD_NS = 40.0;
  localparam real DUT_RXD_NS = 40.0;
  localparam real DUT_CABLE_NS = 20.0;
  localparam int QUARTERS = 4;
  // First sampling clock edge of a pin change to the edge that shows o_resync: synchronizer,
  // P clocks of qualification, output flop, strobe flop
  localparam int STROBE_LATENCY = SYNC_STAGES + DEFAULT_PRESCALER + 2;
  // Prediction of the first phase error: one DUT clock of quantization either side, and one
  // remote clock for its restart on its own echo
  localparam int PREDICT_MARGIN_CLOCKS = 2;
  localparam logic [7:0] CLEAR_COUNTERS_VALUE = 8'h01;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side
  logic remote_txd;
  logic remote_rxd;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_limited_resync"),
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

  int errors;
  int cases;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pin measurement of every resync: the phase error from the falling edge at can_rx and the bit
  // start shown by o_tx_point, the SJW limit on the next sample point, and the limited count
  // ---------------------------------------------------------------------------------------------
  longint clock_count;
  longint last_fall_clock;
  longint last_tx_clock;
  longint last_sample_clock;
  bit sample_since_tx;
  bit measuring;
  logic rx_prev;
  int pending_correction;
  bit correction_due;
  longint correction_from;
  int pin_limited;
  int pin_resyncs;
  int pin_full;
  int max_phase_error;
  int max_limited_error;
  bit first_after_sof;
  int first_errors[$];
  int phase_limited;
  int phase_max_error;
  int max_first_error;
  int stepped_back;

  always @(posedge clk) begin
    clock_count++;
    if (!rst_n) begin
      last_tx_clock = -1;
      last_sample_clock = -1;
      sample_since_tx = 1'b0;
      correction_due = 1'b0;
      first_after_sof = 1'b0;
    end else begin
      // First clock edge that samples a recessive-to-dominant change of the pin
      if ((rx_prev === 1'b1) && (can_rx === 1'b0)) last_fall_clock = clock_count;
      if (u_harness.resync && measuring) begin
        int phase_error;
        bit limited;
        cases++;
        pin_resyncs++;
        if (clock_count != last_fall_clock + STROBE_LATENCY) begin
          fail($sformatf(
               "o_resync %0d clocks after the pin edge, expected %0d",
               clock_count - last_fall_clock,
               STROBE_LATENCY
               ));
        end
        // Position of the edge clock in the bit that began at the last transmit point; after
        // the sample point the edge is early by the bit length
        phase_error = int'(last_fall_clock + STROBE_LATENCY - last_tx_clock) - stepped_back;
        if (sample_since_tx) phase_error -= BIT_CLOCKS;
        limited = (phase_error > SJW_CLOCKS) || (-phase_error > SJW_CLOCKS);
        if (limited) begin
          pin_limited++;
          phase_limited++;
          if (phase_error > max_limited_error) max_limited_error = phase_error;
        end else begin
          pin_full++;
        end
        if ((phase_error > max_phase_error) || (-phase_error > max_phase_error)) begin
          max_phase_error = (phase_error < 0) ? -phase_error : phase_error;
        end
        if (first_after_sof) begin
          first_errors.push_back(phase_error);
          first_after_sof = 1'b0;
        end
        // The next sample point moves by the phase error, or by exactly SJW x P when limited
        if (limited) pending_correction = (phase_error > 0) ? SJW_CLOCKS : -SJW_CLOCKS;
        else pending_correction = phase_error;
        // A lengthening steps the position of this bit back by SJW x P
        if (limited && (phase_error > 0)) stepped_back = SJW_CLOCKS;
        if ((phase_error > phase_max_error) || (-phase_error > phase_max_error)) begin
          phase_max_error = (phase_error < 0) ? -phase_error : phase_error;
        end
        correction_due  = 1'b1;
        correction_from = last_sample_clock;
      end
      if (u_harness.hard_sync) first_after_sof = 1'b1;
      if (u_harness.tx_point) begin
        last_tx_clock = clock_count;
        sample_since_tx = 1'b0;
        stepped_back = 0;
      end
      if (u_harness.sample_point) begin
        if (correction_due && (correction_from >= 0)) begin
          cases++;
          if (clock_count - correction_from != BIT_CLOCKS + pending_correction) begin
            fail($sformatf(
                 "sample point %0d clocks after the previous one, expected %0d + %0d",
                 clock_count - correction_from,
                 BIT_CLOCKS,
                 pending_correction
                 ));
          end
        end
        correction_due = 1'b0;
        last_sample_clock = clock_count;
        sample_since_tx = 1'b1;
      end
    end
    rx_prev = can_rx;
  end

  // ---------------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------------
  can_trace_log bus_log;
  can_frame worst_frames[$];
  int seed;
  string outdir;
  int frames_checked;
  int predicted_checked;

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  task automatic wait_quiet(input string what, input int frames);
    int waited;
    waited = 0;
    while (!(u_remote.engine.quiet() && u_harness.u_stream.engine.quiet())) begin
      wait_bits(1);
      waited++;
      if (waited > FRAME_WAIT_BITS * frames) begin
        fail($sformatf("%s: traffic did not finish", what));
        return;
      end
    end
  endtask

  function automatic void build_worst_frames();
    worst_frames.delete();
    worst_frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h0000000000000000));
    worst_frames.push_back(make_frame(1'b0, ID_BASE_LEGAL_MAX, 1'b0, 8, 64'hFFFFFFFFFFFFFFFF));
    worst_frames.push_back(make_frame(1'b1, 'h00000000, 1'b0, 8, 64'h0000000000000000));
    worst_frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'hFFFFFFFFFFFFFFFF));
    worst_frames.push_back(make_frame(1'b0, 'h555, 1'b0, 8, 64'h5555555555555555));
    worst_frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    worst_frames.push_back(make_frame(1'b0, 'h7C0, 1'b0, 2, 64'h0F0F000000000000));
  endfunction

  // Stuffed index of the first recessive-to-dominant edge after SOF
  function automatic int first_edge_index(input can_frame frame);
    bit bits[$];
    bit stuffed[$];
    bit is_stuff[$];
    int unstuffed_index[$];
    frame.unstuffed_bits(bits);
    stuff_bits(bits, stuffed, is_stuff, unstuffed_index);
    for (int i = 1; i < stuffed.size(); i++) begin
      if ((stuffed[i-1] == REC) && (stuffed[i] == DOM)) return i;
    end
    return -1;
  endfunction

  task automatic check_delivery(input string direction, input can_frame sent[$],
                                input can_frame received[$]);
    if (received.size() != sent.size()) begin
      fail($sformatf("%s: %0d frames sent, %0d received", direction, sent.size(), received.size()));
    end
    for (int i = 0; i < sent.size(); i++) begin
      cases++;
      frames_checked++;
      if ((i >= received.size()) || !received[i].equals(sent[i])) begin
        fail($sformatf(
             "%s frame %0d: sent %s, received %s",
             direction,
             i,
             sent[i].to_string(),
             (i < received.size()) ? received[i].to_string() : "nothing"
             ));
      end
    end
  endtask

  int limited_register_total;
  int predicted_total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    frames_checked = 0;
    predicted_checked = 0;
    clock_count = 0;
    last_fall_clock = -100;
    rx_prev = 1'b1;
    max_first_error = 0;
    stepped_back = 0;
    measuring = 1'b0;
    pin_limited = 0;
    pin_resyncs = 0;
    pin_full = 0;
    max_phase_error = 0;
    max_limited_error = 0;
    limited_register_total = 0;
    predicted_total = 0;
    rst_n = 1'b0;
    bus_log = new();
    build_worst_frames();
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    u_harness.set_dut_delays(DUT_TXD_NS, DUT_RXD_NS);
    u_harness.set_dut_cable(DUT_CABLE_NS);
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_limited_resync.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);

    for (int phase = 0; phase < PHASES; phase++) begin
      can_frame frames[$];
      real remote_loop_ns;
      real remote_bit_ns;
      int register_count;
      int phase_error_max_reg;
      logic [63:0] flags;
      u_remote.set_ppm(OFFSET_PPM[phase]);
      // The remote's own loop, split evenly over its TXD, cable both ways and RXD
      remote_loop_ns = real'($urandom_range(REMOTE_LOOP_MAX_NS, REMOTE_LOOP_MIN_NS));
      u_harness.set_remote_delays(0, remote_loop_ns / QUARTERS, remote_loop_ns / QUARTERS);
      u_harness.set_remote_cable(0, remote_loop_ns / QUARTERS);
      remote_bit_ns = BIT_NS / (1.0 + OFFSET_PPM[phase] * PPM);
      // Reset in operation: the counters start from zero, the remote keeps running
      #(CLOCK_PERIOD_NS * $urandom_range(BIT_CLOCKS * 2, 1));
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (RESET_CLOCKS) @(posedge clk);
      rst_n <= 1'b1;
      wait_bits(SETTLE_BITS);
      first_errors.delete();
      phase_limited = 0;
      phase_max_error = 0;
      measuring = 1'b1;
      frames.delete();
      foreach (worst_frames[i]) frames.push_back(worst_frames[i]);
      for (int i = 0; i < RANDOM_FRAMES; i++) frames.push_back(random_frame(1'b1));
      foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
      wait_quiet("remote frames", frames.size());
      // Prediction from the known delays: the first edge after SOF at stuffed bit k comes the
      // remote's own loop (plus up to one of its clocks) and k bits of rate difference late
      cases++;
      if (first_errors.size() != frames.size()) begin
        fail($sformatf(
             "%0d first resyncs after SOF for %0d frames", first_errors.size(), frames.size()));
      end
      foreach (frames[i]) begin
        int  edge_index;
        real late_ns;
        int  low;
        int  high;
        if (i >= first_errors.size()) break;
        edge_index = first_edge_index(frames[i]);
        late_ns = remote_loop_ns + edge_index * (remote_bit_ns - BIT_NS);
        low = int'($floor(late_ns / CLOCK_PERIOD_NS)) - PREDICT_MARGIN_CLOCKS;
        high = int'($ceil((late_ns + CLOCK_PERIOD_NS) / CLOCK_PERIOD_NS)) + PREDICT_MARGIN_CLOCKS;
        cases++;
        predicted_checked++;
        if (first_errors[i] > max_first_error) max_first_error = first_errors[i];
        if (low > SJW_CLOCKS) predicted_total++;
        else fail($sformatf("frame %0d: the delays do not predict a limited resync", i));
        if ((first_errors[i] < low) || (first_errors[i] > high)) begin
          fail($sformatf(
               "frame %0d: first phase error %0d clocks, predicted %0d..%0d (edge at bit %0d)",
               i,
               first_errors[i],
               low,
               high,
               edge_index
               ));
        end
      end
      // The DUT sends a few frames back, acknowledged by the remote
      for (int i = 0; i < DUT_FRAMES; i++)
      u_harness.u_stream.engine.queue_frame(random_frame(1'b1));
      wait_quiet("dut frames", DUT_FRAMES);
      measuring = 1'b0;
      u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, register_count);
      u_harness.read_reg16(ADDR_PHASE_ERROR_MAX_LO, phase_error_max_reg);
      u_harness.spi_read(ADDR_FLAGS, 1, flags);
      limited_register_total += register_count;
      $write("PHASE offset_ppm=%0.0f remote_loop=%0.0f ns frames=%0d ", OFFSET_PPM[phase],
             remote_loop_ns, frames.size());
      $display("limited_at_pins=%0d RESYNC_LIMITED_COUNT=%0d PHASE_ERROR_MAX=%0d clocks",
               phase_limited, register_count, phase_error_max_reg);
      cases += 3;
      if (register_count != phase_limited) begin
        fail($sformatf(
             "RESYNC_LIMITED_COUNT %0d, %0d limited resyncs at the pins",
             register_count,
             phase_limited
             ));
      end
      if (!flags[FLAG_RESYNC_LIMITED])
        fail($sformatf("FLAGS 0x%02x: RESYNC_LIMITED clear", flags[7:0]));
      if (phase_error_max_reg < phase_max_error) begin
        fail($sformatf(
             "PHASE_ERROR_MAX %0d below a measured phase error of %0d",
             phase_error_max_reg,
             phase_max_error
             ));
      end
      // The counter restarts from zero after CLEAR_COUNTERS
      u_harness.write_reg(ADDR_CONTROL, CLEAR_COUNTERS_VALUE);
      u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, register_count);
      cases++;
      if (register_count != 0) fail("RESYNC_LIMITED_COUNT not cleared by CLEAR_COUNTERS");
    end
    check_delivery("remote to dut", u_remote.engine.sent, u_harness.u_stream.engine.received);
    check_delivery("dut to remote", u_harness.u_stream.engine.sent, u_remote.engine.received);
    errors += u_harness.u_stream.errors + u_harness.u_stream.engine.error_count + u_remote.engine.error_count;
    if (u_harness.u_stream.bit_errors_seen != u_harness.u_stream.bit_errors_ack) begin
      fail($sformatf(
           "%0d bit errors outside the ACK slot of own frames",
           u_harness.u_stream.bit_errors_seen - u_harness.u_stream.bit_errors_ack
           ));
    end
    if (pin_limited == 0) fail("no limited resync at the pins");
    if (pin_limited < predicted_total) begin
      fail($sformatf(
           "%0d limited resyncs, the delays predict at least %0d", pin_limited, predicted_total));
    end
    cases += u_harness.u_stream.checks + u_harness.u_stream.engine.bits_sampled;
    u_harness.close_trace();
    if (!bus_log.write({outdir, "/tb_top_limited_resync.frames"})) fail("cannot write frames");
    $write("FIGURE tb_top_limited_resync sampling_errors=%0d target=0 offsets=+10000,-10000 ppm ",
           errors);
    $write(
        "max_phase_error=%0d clocks (%0.0f ns) first_after_remote_sof_max=%0d clocks (%0.0f ns) ",
        max_phase_error, max_phase_error * CLOCK_PERIOD_NS, max_first_error,
        max_first_error * CLOCK_PERIOD_NS);
    $write("SJWxP=%0d clocks limited_resyncs=%0d ", SJW_CLOCKS, pin_limited);
    $display("RESYNC_LIMITED_COUNT=%0d predicted_at_least=%0d full_resyncs=%0d frames=%0d",
             limited_register_total, predicted_total, pin_full, frames_checked);
    $display("RESULT tb_top_limited_resync cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_limited_resync failed");
  end

  // Assertions

  a_sync_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
