// Triple sampling at the top level: a remote node sends frames, noise pulses of one to two quanta
// land on one of the three samples of a bit at the DUT's RXD, and with SAM on every frame and every
// bit arrives intact. With SAM off the same pulses on the first two samples do nothing and those on
// the sample point corrupt a bit, and with SAM on one pulse over the first two samples does, so the
// noise is shown to reach each sample.
`timescale 1ns / 1ps
module tb_top_sam;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int CLOCK_NS = 25;
  localparam int SYNC_SEG_TQ = 1;
  localparam int TQ_CLOCKS = DEFAULT_PRESCALER;
  localparam int BIT_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2) * TQ_CLOCKS;
  localparam int SP_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1) * TQ_CLOCKS;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  // The three samples: SP - 2P, SP - P and the sample clock SP (P clocks a quantum)
  localparam int SAMPLES = 3;
  localparam int SAMPLE_POS[SAMPLES] = '{
      SP_CLOCKS - 2 * TQ_CLOCKS,
      SP_CLOCKS - TQ_CLOCKS,
      SP_CLOCKS
  };
  localparam int SAMPLE_POINT = 2;
  // Pulse widths: long enough to pass the one-quantum filter (P + 1 samples and a nanosecond),
  // short enough to stay clear of the neighbouring samples one quantum away on either side
  localparam int WIDTH_MIN_NS = (TQ_CLOCKS + 1) * CLOCK_NS + 1;
  localparam int WIDTH_MAX_NS = 2 * TQ_CLOCKS * CLOCK_NS - 10;
  localparam int RANDOM_FRAMES = 6;
  localparam int SECOND_BATCH_FRAMES = 4;
  localparam int TEETH_FRAMES = 4;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int SAM_CONFIG_WAIT_BITS = 14;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int WATCHDOG_CLOCKS = 3_000_000;
  // Round trip kept below SJW x P, so that the first resync after a start of frame is full and
  // the DUT's bit grid stays on the remote's: the pulses can be aimed from the pin edges alone
  localparam int LOOP_MIN_NS = 40;
  localparam int LOOP_MAX_NS = 200;
  localparam int HS_RECESSIVE_BITS = 10;
  localparam int ACK_DELIM_BITS = 1;

  logic clk;
  logic rst_n;

  logic can_rx;

  logic dut_rxd;
  logic noise_flip;
  logic remote_txd;
  logic remote_rxd;

  // The noise acts on the DUT's receive line only: the bus and the remote stay clean
  assign can_rx = dut_rxd ^ noise_flip;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_sam"),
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

  olive_sync_tb_noise u_noise (.o_flip(noise_flip));

  olive_sync_tb_remote_node #(
      .NAME("remote")
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  int errors;
  int cases;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  // Aiming. The DUT's sampled bus instant lies SP clocks after the first clock edge that takes a
  // synchronizing falling edge at the pin, and its samples SP - 2P and SP - P clocks after it. A
  // falling edge on the clean RXD restarts this grid unless the DUT drives dominant (its own echo,
  // ignored by the transmitter rule). Pulses go only into bits that follow a dominant bit: their
  // own edges are then not eligible for synchronization and the grid stays where it is.
  bit noise_on;
  // One pulse over the first and the second sample of the same bit
  bit noise_pair;
  int pair_pulses;
  bit [SAMPLES-1:0] noise_targets;
  int next_target;
  int grid_pos;
  bit grid_valid;
  logic rxd_prev;
  int pulses[SAMPLES];

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_valid = 1'b0;
      grid_pos   = 0;
      rxd_prev   = 1'b1;
    end else begin
      if (rxd_prev && !dut_rxd && u_harness.can_tx) begin
        grid_pos   = 0;
        grid_valid = 1'b1;
      end else begin
        grid_pos = (grid_pos + 1 >= BIT_CLOCKS) ? 0 : grid_pos + 1;
      end
      rxd_prev = dut_rxd;
      if (grid_valid && (grid_pos == SP_CLOCKS) && (dut_rxd == DOM) && noise_on) begin
        int target;
        int width_ns;
        int offset_clocks;
        if (noise_pair) begin
          // Starts like a pulse on the first sample and ends like one on the second
          offset_clocks = BIT_CLOCKS - SP_CLOCKS + SAMPLE_POS[0];
          width_ns = int'($urandom_range(WIDTH_MAX_NS, WIDTH_MIN_NS));
          u_noise.pulse(offset_clocks * CLOCK_NS - (width_ns + 1) / 2,
                        width_ns + TQ_CLOCKS * CLOCK_NS);
          pair_pulses++;
        end else if (noise_targets != '0) begin
          while (!noise_targets[next_target]) next_target = (next_target + 1) % SAMPLES;
          target = next_target;
          next_target = (next_target + 1) % SAMPLES;
          width_ns = int'($urandom_range(WIDTH_MAX_NS, WIDTH_MIN_NS));
          // From this clock edge to the target sample of the next bit
          offset_clocks = BIT_CLOCKS - SP_CLOCKS + SAMPLE_POS[target];
          // The noise starts on the next whole nanosecond plus the delay: centred within 0.5 ns
          u_noise.pulse(offset_clocks * CLOCK_NS - (width_ns + 1) / 2, width_ns);
          pulses[target]++;
        end
      end
    end
  end

  // Bit-level compare: every frame the remote sends must be sampled bit for bit, from its start of
  // frame through the stuffed fields, CRC delimiter, acknowledge, ACK delimiter and end of frame
  can_frame expected_frames[$];
  bit expected_bits[$];
  bit in_frame;
  int frame_bit;
  int recessive_run;
  int bits_compared;
  int bit_mismatches;
  int frames_compared;
  bit stop_noise_on_mismatch;

  function automatic void build_expected(input can_frame frame);
    bit bits[$];
    bit is_stuff[$];
    int unstuffed_index[$];
    frame.unstuffed_bits(bits);
    stuff_bits(bits, expected_bits, is_stuff, unstuffed_index);
    expected_bits.push_back(REC);  // CRC delimiter
    expected_bits.push_back(DOM);  // acknowledge by the DUT's layer
    for (int i = 0; i < ACK_DELIM_BITS + EOF_BITS; i++) expected_bits.push_back(REC);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      recessive_run <= 0;
    end else if (u_harness.sample_point) begin
      if (!in_frame) begin
        if ((u_harness.sampled_bit == DOM) && (recessive_run >= HS_RECESSIVE_BITS)
            && (expected_frames.size() > 0)) begin
          build_expected(expected_frames[0]);
          in_frame  <= 1'b1;
          frame_bit <= 1;
          bits_compared++;
        end
      end else begin
        bits_compared++;
        if (u_harness.sampled_bit !== expected_bits[frame_bit]) begin
          bit_mismatches++;
          $display("MISMATCH frame %s bit %0d: sampled %b, expected %b at %0.0f ns",
                   expected_frames[0].to_string(), frame_bit, u_harness.sampled_bit,
                   expected_bits[frame_bit], $realtime);
          // The remote sends the frame again after the error frame
          in_frame <= 1'b0;
          if (stop_noise_on_mismatch) noise_on = 1'b0;
        end else if (frame_bit + 1 == expected_bits.size()) begin
          void'(expected_frames.pop_front());
          frames_compared++;
          in_frame <= 1'b0;
        end else begin
          frame_bit <= frame_bit + 1;
        end
      end
      recessive_run <= (u_harness.sampled_bit == REC) ? recessive_run + 1 : 0;
    end
  end

  can_trace_log bus_log;
  int seed;
  string outdir;
  real loop_ns;
  int remote_index;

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
        fail($sformatf(
             "%s: traffic did not finish (remote %s, dut %s)",
             what,
             u_remote.engine.state.name(),
             u_harness.u_stream.engine.state.name()
             ));
        return;
      end
    end
    wait_bits(HS_RECESSIVE_BITS);
  endtask

  // Writes SHADOW_SAM on the idle bus and checks that the commit made it active
  task automatic set_sam(input logic [7:0] sam_value);
    logic [7:0] value;
    u_harness.write_reg(ADDR_SHADOW_SAM, sam_value);
    wait_bits(SAM_CONFIG_WAIT_BITS);
    u_harness.read_reg(ADDR_ACTIVE_SAM, value);
    cases++;
    if (value !== sam_value) fail($sformatf("ACTIVE_SAM %02h, expected %02h", value, sam_value));
    u_harness.read_reg(ADDR_STATUS2, value);
    cases++;
    if (value !== (sam_value << STATUS2_SAM)) begin
      fail($sformatf("STATUS2 %02h, expected %02h", value, sam_value << STATUS2_SAM));
    end
  endtask

  task automatic send_frames(input can_frame frames[$]);
    foreach (frames[i]) begin
      expected_frames.push_back(frames[i]);
      u_remote.engine.queue_frame(frames[i]);
    end
  endtask

  // Every frame the remote completed must be the next one the DUT's layer received, unchanged
  task automatic check_delivery(input string what);
    for (int i = remote_index; i < u_remote.engine.sent.size(); i++) begin
      cases++;
      if ((i >= u_harness.u_stream.engine.received.size()) || !u_harness.u_stream.engine.received[i].equals(
              u_remote.engine.sent[i]
          )) begin
        fail($sformatf(
             "%s frame %0d: sent %s, received %s",
             what,
             i,
             u_remote.engine.sent[i].to_string(),
             (i < u_harness.u_stream.engine.received.size()) ?
                           u_harness.u_stream.engine.received[i].to_string() : "nothing"
             ));
      end
    end
    if (u_harness.u_stream.engine.received.size() != u_remote.engine.sent.size()) begin
      fail($sformatf(
           "%s: %0d frames sent, %0d received",
           what,
           u_remote.engine.sent.size(),
           u_harness.u_stream.engine.received.size()
           ));
    end
    remote_index = u_remote.engine.sent.size();
    if (expected_frames.size() != 0) begin
      fail($sformatf("%s: %0d frames never compared bit by bit", what, expected_frames.size()));
      expected_frames.delete();
    end
  endtask

  function automatic void build_frames(ref can_frame frames[$], input int random_count);
    frames.delete();
    frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h0000000000000000));
    frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'hFFFFFFFFFFFFFFFF));
    frames.push_back(make_frame(1'b0, 'h555, 1'b0, 8, 64'h5555555555555555));
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    for (int i = 0; i < random_count; i++) frames.push_back(random_frame(1'b1));
  endfunction

  int on_pulses[SAMPLES];
  int on_mismatches;
  int on_bits;
  int on_frames;
  int off_side_pulses;
  int off_side_mismatches;
  int off_sp_pulses;
  int off_sp_mismatches;
  int off_sp_errors;
  int pair_mismatches;
  int mismatch_base;
  int pair_errors;

  initial begin
    can_frame frames[$];
    int dut_share;
    int stream_errors_before;
    int engine_errors_before;
    int bit_errors_outside_ack;
    logic [7:0] value;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    noise_on = 1'b0;
    noise_pair = 1'b0;
    pair_pulses = 0;
    noise_targets = '0;
    next_target = 0;
    bits_compared = 0;
    bit_mismatches = 0;
    frames_compared = 0;
    stop_noise_on_mismatch = 1'b0;
    remote_index = 0;
    foreach (pulses[i]) pulses[i] = 0;
    rst_n   = 1'b0;
    bus_log = new();
    #1;
    u_remote.engine.log = bus_log;
    u_remote.set_ppm(0.0);
    loop_ns   = real'($urandom_range(LOOP_MAX_NS, LOOP_MIN_NS));
    dut_share = $urandom_range(3, 1);
    u_harness.set_loop_split(loop_ns, dut_share);
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_sam.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);

    // SAM on: pulses on each of the three samples in turn
    set_sam(8'h01);
    build_frames(frames, RANDOM_FRAMES);
    noise_targets = 3'b111;
    noise_on = 1'b1;
    send_frames(frames);
    wait_quiet("triple sampling, pulses on all three samples", frames.size());
    noise_on = 1'b0;
    check_delivery("triple sampling, pulses on all three samples");

    // Reset in operation clears SAM; written again, pulses on the sample point only
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);
    u_harness.read_reg(ADDR_ACTIVE_SAM, value);
    cases++;
    if (value !== 8'h00) fail($sformatf("ACTIVE_SAM %02h after reset, expected 00", value));
    set_sam(8'h01);
    frames.delete();
    for (int i = 0; i < SECOND_BATCH_FRAMES; i++) frames.push_back(random_frame(1'b1));
    noise_targets = 3'b100;
    noise_on = 1'b1;
    send_frames(frames);
    wait_quiet("triple sampling, pulses on the sample point", frames.size());
    noise_on = 1'b0;
    check_delivery("triple sampling, pulses on the sample point");
    foreach (pulses[i]) on_pulses[i] = pulses[i];
    on_mismatches = bit_mismatches;
    on_bits = bits_compared;
    on_frames = frames_compared;
    for (int i = 0; i < SAMPLES; i++) begin
      cases++;
      if (on_pulses[i] == 0) fail($sformatf("no pulse placed on sample %0d", i + 1));
    end
    if (on_mismatches != 0) fail($sformatf("%0d sampled bits changed by noise", on_mismatches));
    mismatch_base = bit_mismatches;
    bit_errors_outside_ack = u_harness.u_stream.bit_errors_seen - u_harness.u_stream.bit_errors_ack;
    if (bit_errors_outside_ack != 0) fail($sformatf("%0d bit errors", bit_errors_outside_ack));
    errors += u_harness.u_stream.errors + u_harness.u_stream.engine.error_count + u_remote.engine.error_count;
    stream_errors_before = u_harness.u_stream.errors;
    engine_errors_before = u_harness.u_stream.engine.error_count + u_remote.engine.error_count;

    // The bus trace ends here: the corrupted frames below end in error frames
    u_harness.close_trace();
    u_remote.engine.log = null;
    if (!bus_log.write({outdir, "/tb_top_sam.frames"})) fail("cannot write the frames file");

    // SAM on, one pulse over two samples: the majority follows it
    u_harness.u_stream.engine.report_errors = 1'b0;
    u_remote.engine.report_errors = 1'b0;
    frames.delete();
    frames.push_back(random_frame(1'b1));
    noise_targets = '0;
    noise_pair = 1'b1;
    stop_noise_on_mismatch = 1'b1;
    noise_on = 1'b1;
    send_frames(frames);
    wait_quiet("triple sampling, one pulse over two samples", 2 * frames.size());
    noise_on = 1'b0;
    noise_pair = 1'b0;
    stop_noise_on_mismatch = 1'b0;
    pair_mismatches = bit_mismatches - mismatch_base;
    pair_errors = u_harness.u_stream.engine.error_count + u_remote.engine.error_count - engine_errors_before;
    cases++;
    if (pair_pulses == 0) fail("no pulse placed over two samples");
    if (pair_mismatches == 0) fail("a pulse over two samples with SAM on changed no bit");
    if (pair_errors == 0) fail("a pulse over two samples with SAM on raised no frame error");
    check_delivery("triple sampling, one pulse over two samples");
    engine_errors_before = u_harness.u_stream.engine.error_count + u_remote.engine.error_count;
    u_harness.u_stream.engine.report_errors = 1'b1;
    u_remote.engine.report_errors = 1'b1;
    mismatch_base = bit_mismatches;

    // SAM off: the first two samples no longer count
    set_sam(8'h00);
    frames.delete();
    for (int i = 0; i < TEETH_FRAMES; i++) frames.push_back(random_frame(1'b1));
    noise_targets = 3'b011;
    noise_on = 1'b1;
    foreach (pulses[i]) pulses[i] = 0;
    send_frames(frames);
    wait_quiet("no triple sampling, pulses on the first two samples", frames.size());
    noise_on = 1'b0;
    check_delivery("no triple sampling, pulses on the first two samples");
    off_side_pulses = pulses[0] + pulses[1];
    off_side_mismatches = bit_mismatches - mismatch_base;
    mismatch_base = bit_mismatches;
    if (off_side_pulses == 0) fail("no pulse placed on the first two samples");
    if (off_side_mismatches != 0) begin
      fail($sformatf("%0d bits changed by pulses off the sample point", off_side_mismatches));
    end
    errors += u_harness.u_stream.engine.error_count + u_remote.engine.error_count - engine_errors_before;
    engine_errors_before = u_harness.u_stream.engine.error_count + u_remote.engine.error_count;

    // SAM off, pulses on the sample point: the first one must change a bit; the error frame and
    // the retransmission that follow are the nodes' business, the noise stops at the change
    u_harness.u_stream.engine.report_errors = 1'b0;
    u_remote.engine.report_errors = 1'b0;
    frames.delete();
    frames.push_back(random_frame(1'b1));
    pulses[SAMPLE_POINT] = 0;
    noise_targets = 3'b100;
    stop_noise_on_mismatch = 1'b1;
    noise_on = 1'b1;
    send_frames(frames);
    wait_quiet("no triple sampling, pulses on the sample point", 2 * frames.size());
    noise_on = 1'b0;
    off_sp_pulses = pulses[SAMPLE_POINT];
    off_sp_mismatches = bit_mismatches - mismatch_base;
    off_sp_errors = u_harness.u_stream.engine.error_count + u_remote.engine.error_count
        - engine_errors_before;
    cases++;
    if (off_sp_mismatches == 0) fail("pulses on the sample point without SAM changed no bit");
    if (off_sp_errors == 0) fail("pulses on the sample point without SAM raised no frame error");
    // The frame goes through once the noise has stopped
    if ((u_remote.engine.sent.size() != u_harness.u_stream.engine.received.size())
        || (u_remote.engine.sent.size() == 0)
        || !u_harness.u_stream.engine.received[$].equals(
            frames[0]
        )) begin
      fail("the frame was not received after the noise stopped");
    end
    errors += u_harness.u_stream.errors - stream_errors_before;
    cases += bits_compared + frames_compared + u_harness.u_stream.checks;

    $write("FIGURE tb_top_sam sam_on_corrupted_bits=%0d target=0 frames=%0d bits=%0d ",
           on_mismatches, on_frames, on_bits);
    $write("pulses sample1=%0d sample2=%0d sample_point=%0d width=%0d..%0d ns; ", on_pulses[0],
           on_pulses[1], on_pulses[2], WIDTH_MIN_NS, WIDTH_MAX_NS);
    $write("one pulse over two samples=%0d corrupted=%0d (expected >=1); ", pair_pulses,
           pair_mismatches);
    $write("sam_off: first two samples pulses=%0d corrupted=%0d (expected 0), ", off_side_pulses,
           off_side_mismatches);
    $display("sample point pulses=%0d corrupted=%0d frame errors=%0d (expected >=1) loop=%0.0f ns",
             off_sp_pulses, off_sp_mismatches, off_sp_errors, loop_ns);
    $display("RESULT tb_top_sam cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_sam failed");
  end

  // Assertions


  a_mode_normal :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.mode == MODE_NORMAL)
  else $error("o_mode not NORMAL with only triple sampling written");

endmodule
