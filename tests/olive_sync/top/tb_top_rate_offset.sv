// Target test: no sampling error on frames from a remote node whose bit rate is off by +1 % and
// by -1 %. The remote sends worst-case stuffing patterns and random frames, the bit-stream model
// in front of olive_sync receives and acknowledges them, and sends a few frames back. Both offsets
// run again with triple sampling written over SPI and committed, with the same target.
`timescale 1ns / 1ps
module tb_top_rate_offset;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam int SJW_CLOCKS = DEFAULT_SJW * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int PHASES = 2;
  localparam real OFFSET_PPM[PHASES] = '{10000.0, -10000.0};
  localparam int RANDOM_FRAMES = 16;
  localparam int DUT_FRAMES = 4;
  // Longest run between resynchronizing edges that stuffing allows
  localparam int STUFF_EDGE_GAP_MAX = 10;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  // Longest frame with stuffing and interframe space, in bits, with margin for one retry
  localparam int FRAME_WAIT_BITS = 400;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  // Round-trip loop delay of this bench (transceivers and cable), drawn per seed. A transmitter
  // restarts its SOF on its own echo, so the first edge after SOF carries the remote's own loop
  // delay on top of the drift; a limited resync there is correct behavior, and only reported.
  localparam int LOOP_MIN_NS = 100;
  localparam int LOOP_MAX_NS = 400;
  // The loop is cut in quarters; the DUT side takes 1 to 3 of them, split evenly over its TXD,
  // RXD and cable both ways (share x T / 16 each)
  localparam int SHARE_MIN = 1;
  localparam int SHARE_MAX = 3;
  // Runs without and then with triple sampling
  localparam int SAM_STATES = 2;
  localparam int SAM_CONFIG_WAIT_BITS = 14;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side
  logic remote_txd;
  logic remote_rxd;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_rate_offset"),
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

  // Phase error of every applied correction: the interval between two sample points that holds
  // an o_resync, minus the nominal bit length N. A full correction moves the next sample point by
  // exactly the phase error; a limited one by SJW x P.
  int interval_clocks;
  bit interval_valid;
  bit interval_resync;
  bit interval_hard_sync;
  bit measuring;
  int phase_error_max_clocks;
  int phase_error_phase_max_clocks;
  int corrections;
  int corrections_at_sjw;
  int plain_bits;
  int errors;
  int cases;

  always @(posedge clk) begin
    if (!rst_n) begin
      interval_valid <= 1'b0;
      interval_clocks <= 0;
      interval_resync <= 1'b0;
      interval_hard_sync <= 1'b0;
    end else if (u_harness.sample_point) begin
      if (interval_valid && measuring && !interval_hard_sync && !u_harness.hard_sync) begin
        int phase_clocks;
        phase_clocks = interval_clocks + 1 - BIT_CLOCKS;
        if (interval_resync || u_harness.resync) begin
          corrections++;
          if (phase_clocks < 0) phase_clocks = -phase_clocks;
          // A shift of exactly SJW x P is a full correction of that size or a limited one
          if (phase_clocks == SJW_CLOCKS) corrections_at_sjw++;
          if (phase_clocks > phase_error_max_clocks) phase_error_max_clocks = phase_clocks;
          if (phase_clocks > phase_error_phase_max_clocks) begin
            phase_error_phase_max_clocks = phase_clocks;
          end
        end else begin
          plain_bits++;
          if (phase_clocks != 0) begin
            errors++;
            $display("ERROR bit of %0d clocks without synchronization at %0.0f ns",
                     interval_clocks + 1, $realtime);
          end
        end
      end
      interval_valid <= 1'b1;
      interval_clocks <= 0;
      interval_resync <= 1'b0;
      interval_hard_sync <= 1'b0;
    end else begin
      interval_clocks <= interval_clocks + 1;
      if (u_harness.resync) interval_resync <= 1'b1;
      if (u_harness.hard_sync) interval_hard_sync <= 1'b1;
    end
  end

  can_trace_log bus_log;
  can_frame worst_frames[$];
  int seed;
  string outdir;
  int frames_checked;
  int bits_checked;
  int longest_gap;
  real loop_ns;

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  // Waits until both nodes have nothing to send and the bus is idle
  task automatic wait_quiet(input string what, input int frames);
    int waited;
    waited = 0;
    while (!(u_remote.engine.quiet() && u_harness.u_stream.engine.quiet())) begin
      wait_bits(1);
      waited++;
      if (waited > FRAME_WAIT_BITS * frames) begin
        errors++;
        $display("ERROR %s: traffic did not finish (remote %s, dut %s)", what,
                 u_remote.engine.state.name(), u_harness.u_stream.engine.state.name());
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
    worst_frames.push_back(make_frame(1'b0, 'h2AA, 1'b0, 8, 64'hAAAAAAAAAAAAAAAA));
    worst_frames.push_back(make_frame(1'b0, 'h0F0, 1'b0, 8, 64'h0F0F0F0F0F0F0F0F));
    // Runs of five with the stuff bit starting the next run: ten bits between edges
    worst_frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    worst_frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h83E0F83E0F83E0F8));
    worst_frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    worst_frames.push_back(make_frame(1'b0, ID_BASE_LEGAL_MAX, 1'b0, 8, 64'h00000000FFFFFFFF));
    worst_frames.push_back(make_frame(1'b1, 'h00000000, 1'b0, 8, 64'hFFFFFFFF00000000));
    worst_frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'hF83E0F83E0F83E0F));
  endfunction

  function automatic int frame_edge_gap(input can_frame frame);
    bit bits[$];
    bit stuffed[$];
    bit is_stuff[$];
    int unstuffed_index[$];
    frame.unstuffed_bits(bits);
    stuff_bits(bits, stuffed, is_stuff, unstuffed_index);
    return longest_edge_gap(stuffed);
  endfunction

  // Every frame one node sent must be the next frame the other node received, unchanged
  task automatic check_delivery(input string direction, input can_frame sent[$],
                                input can_frame received[$], inout int next_index);
    for (int i = next_index; i < sent.size(); i++) begin
      cases++;
      frames_checked++;
      if ((i >= received.size()) || !received[i].equals(sent[i])) begin
        errors++;
        $display("ERROR %s frame %0d: sent %s, received %s", direction, i, sent[i].to_string(),
                 (i < received.size()) ? received[i].to_string() : "nothing");
      end
    end
    if (received.size() != sent.size()) begin
      errors++;
      $display("ERROR %s: %0d frames sent, %0d received", direction, sent.size(), received.size());
    end
    next_index = sent.size();
  endtask

  // Writes SHADOW_SAM on the idle bus and checks that the commit made it active
  task automatic set_sam(input logic [7:0] sam_value);
    logic [7:0] value;
    u_harness.write_reg(ADDR_SHADOW_SAM, sam_value);
    wait_bits(SAM_CONFIG_WAIT_BITS);
    u_harness.read_reg(ADDR_ACTIVE_SAM, value);
    cases++;
    if (value !== sam_value) begin
      errors++;
      $display("ERROR ACTIVE_SAM %02h, expected %02h", value, sam_value);
    end
    u_harness.read_reg(ADDR_STATUS2, value);
    cases++;
    if (value !== (sam_value << STATUS2_SAM)) begin
      errors++;
      $display("ERROR STATUS2 %02h, expected %02h", value, sam_value << STATUS2_SAM);
    end
  endtask

  // Everything counted as a sampling error so far
  function automatic int errors_so_far();
    return errors + u_harness.u_stream.errors + u_harness.u_stream.engine.error_count + u_remote.engine.error_count
        + (u_harness.u_stream.bit_errors_seen - u_harness.u_stream.bit_errors_ack);
  endfunction

  int remote_index;
  int dut_index;
  int limited_total;
  // Figures of the runs without triple sampling
  int off_frames;
  int off_bits;
  int off_phase_error_max;
  int off_corrections;
  int off_at_sjw;
  int off_limited;
  int off_errors;
  int sam_errors;
  int errors_after_runs;

  initial begin
    int dut_share;
    int corrections_before;
    int phase_error_reg;
    int limited_reg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    frames_checked = 0;
    bits_checked = 0;
    measuring = 1'b0;
    phase_error_max_clocks = 0;
    corrections = 0;
    corrections_at_sjw = 0;
    limited_total = 0;
    plain_bits = 0;
    remote_index = 0;
    dut_index = 0;
    rst_n = 1'b0;
    bus_log = new();
    build_worst_frames();
    longest_gap = 0;
    foreach (worst_frames[i]) begin
      if (frame_edge_gap(worst_frames[i]) > longest_gap)
        longest_gap = frame_edge_gap(worst_frames[i]);
    end
    if (longest_gap != STUFF_EDGE_GAP_MAX) begin
      errors++;
      $display("ERROR worst-case frames reach %0d bits between edges, not %0d", longest_gap,
               STUFF_EDGE_GAP_MAX);
    end
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    loop_ns = real'($urandom_range(LOOP_MAX_NS, LOOP_MIN_NS));
    // The DUT side takes dut_share quarters of the loop: TXD, RXD and its cable both ways
    dut_share = $urandom_range(SHARE_MAX, SHARE_MIN);
    u_harness.set_loop_split(loop_ns, dut_share);
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_rate_offset.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);

    for (int run = 0; run < SAM_STATES * PHASES; run++) begin
      can_frame frames[$];
      int phase;
      int sam;
      phase = run % PHASES;
      sam   = run / PHASES;
      if (run == PHASES) begin
        // Figures without triple sampling, as measured before it is switched on
        off_frames = frames_checked;
        off_bits = u_harness.u_stream.engine.bits_sampled;
        off_phase_error_max = phase_error_max_clocks;
        off_corrections = corrections;
        off_at_sjw = corrections_at_sjw;
        off_limited = limited_total;
        off_errors = errors_so_far();
        phase_error_max_clocks = 0;
      end
      u_remote.set_ppm(OFFSET_PPM[phase]);
      // Reset in operation: the DUT restarts between frames while the remote keeps running
      #(CLOCK_PERIOD_NS * $urandom_range(BIT_CLOCKS * 2, 1));
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (RESET_CLOCKS) @(posedge clk);
      rst_n <= 1'b1;
      wait_bits(SETTLE_BITS);
      // Reset leaves triple sampling off; the runs that use it write it again
      if (sam == 1) set_sam(8'h01);
      phase_error_phase_max_clocks = 0;
      corrections_before = corrections;
      measuring = 1'b1;
      frames.delete();
      foreach (worst_frames[i]) frames.push_back(worst_frames[i]);
      for (int i = 0; i < RANDOM_FRAMES; i++) frames.push_back(random_frame(1'b1));
      // Back-to-back frames: each SOF follows the intermission of the frame before
      foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
      wait_quiet("remote frames", frames.size());
      measuring = 1'b0;
      // Snapshot registers of the receive part; the own ACK echo is among the edges they count
      u_harness.read_reg16(ADDR_PHASE_ERROR_MAX_LO, phase_error_reg);
      u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, limited_reg);
      $write("PHASE sam=%0d offset_ppm=%0.0f frames=%0d resyncs=%0d ", sam, OFFSET_PPM[phase],
             frames.size(), corrections - corrections_before);
      $write("max_phase_error=%0d clocks (%0.0f ns) ", phase_error_phase_max_clocks,
             phase_error_phase_max_clocks * CLOCK_PERIOD_NS);
      $display("PHASE_ERROR_MAX=%0d clocks RESYNC_LIMITED_COUNT=%0d", phase_error_reg, limited_reg);
      limited_total += limited_reg;
      // The register holds the largest |e| since reset, so never less than a correction made
      cases++;
      if (phase_error_reg < phase_error_phase_max_clocks) begin
        errors++;
        $display("ERROR PHASE_ERROR_MAX %0d clocks below a correction of %0d clocks",
                 phase_error_reg, phase_error_phase_max_clocks);
      end
      // The DUT sends a few frames back; the remote acknowledges them from its own timing
      u_harness.u_stream.engine.queue_frame(worst_frames[$urandom_range(worst_frames.size()-1, 0)]);
      for (int i = 1; i < DUT_FRAMES; i++)
      u_harness.u_stream.engine.queue_frame(random_frame(1'b1));
      wait_quiet("dut frames", DUT_FRAMES);
      check_delivery("remote to dut", u_remote.engine.sent, u_harness.u_stream.engine.received,
                     remote_index);
      check_delivery("dut to remote", u_harness.u_stream.engine.sent, u_remote.engine.received,
                     dut_index);
    end

    bits_checked = u_harness.u_stream.engine.bits_sampled;
    cases += bits_checked + u_harness.u_stream.checks + corrections + plain_bits;
    sam_errors = errors_so_far() - off_errors;
    errors += u_harness.u_stream.errors + u_harness.u_stream.engine.error_count + u_remote.engine.error_count;
    errors_after_runs = errors;
    if (u_harness.u_stream.bit_errors_seen != u_harness.u_stream.bit_errors_ack) begin
      errors++;
      $display("ERROR %0d bit errors outside the ACK slot of own frames",
               u_harness.u_stream.bit_errors_seen - u_harness.u_stream.bit_errors_ack);
    end
    if (frames_checked == 0) begin
      errors++;
      $display("ERROR no frame checked");
    end
    u_harness.close_trace();
    if (!bus_log.write({outdir, "/tb_top_rate_offset.frames"})) begin
      errors++;
      $display("ERROR cannot write the frames file");
    end
    // Errors of the checks after the runs belong to both figures
    off_errors += errors - errors_after_runs;
    sam_errors += errors - errors_after_runs;
    $write("FIGURE tb_top_rate_offset sampling_errors=%0d target=0 offsets=+10000,-10000 ppm ",
           off_errors);
    $write("frames=%0d bits=%0d max_phase_error=%0.0f ns (%0d clocks, from o_resync: ", off_frames,
           off_bits, off_phase_error_max * CLOCK_PERIOD_NS, off_phase_error_max);
    $write("sample-point interval minus N) resyncs=%0d at_sjw=%0d ", off_corrections, off_at_sjw);
    $display("RESYNC_LIMITED_COUNT=%0d loop_delay=%0.0f ns", off_limited, loop_ns);
    $write("FIGURE tb_top_rate_offset_sam sampling_errors=%0d target=0 offsets=+10000,-10000 ppm ",
           sam_errors);
    $write("triple sampling on: frames=%0d bits=%0d max_phase_error=%0.0f ns (%0d clocks) ",
           frames_checked - off_frames, bits_checked - off_bits,
           phase_error_max_clocks * CLOCK_PERIOD_NS, phase_error_max_clocks);
    $write("resyncs=%0d at_sjw=%0d ", corrections - off_corrections,
           corrections_at_sjw - off_at_sjw);
    $display("RESYNC_LIMITED_COUNT=%0d loop_delay=%0.0f ns", limited_total - off_limited, loop_ns);
    $display("RESULT tb_top_rate_offset cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_rate_offset failed");
  end

  // Assertions


endmodule
