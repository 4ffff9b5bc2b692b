// Operating modes at the top level. The node's data-link layer sends a frame in each mode; the bus
// is decoded by sigrok-cli. NORMAL and LOOPBACK_EXTERNAL put the frame on the bus, LISTEN_ONLY and
// LOOPBACK_INTERNAL keep o_can_tx recessive; LOOPBACK_INTERNAL samples its own bits while a remote
// node uses the bus; listen-only receives frames at +1 % and -1 %. Also: o_mode at each commit, a
// mid-frame write, illegal codes, the transmitter rule and the transmit dominant timeout per mode.
`timescale 1ns / 1ps
module tb_top_modes;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  // A short transmit timeout, above the longest dominant run of a clean frame (5 bits)
  localparam int TX_TIMEOUT_CLKS = 1000;
  localparam int REMOTES = 2;
  localparam int ACKER_INDEX = 1;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int COMMIT_WAIT_BITS = 16;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int WATCHDOG_CLOCKS = 4_000_000;
  localparam int LOOP_MIN_NS = 50;
  localparam int LOOP_MAX_NS = 300;
  localparam real OFFSET_PPM[2] = '{10000.0, -10000.0};
  localparam int LISTEN_FRAMES = 4;
  localparam int UNRELATED_FRAMES = 3;
  localparam int LISTEN_TRY_BITS = 40;
  // The mid-frame write goes out this many bits into the frame
  localparam int MID_FRAME_BIT = 20;
  // ACTIVE_MODE reads stop after this many recessive bits, so no SPI frame is in progress at
  // the end of the eleventh (a frame in progress would hold the commit back)
  localparam int READS_STOP_RECESSIVE = 8;
  localparam int ILLEGAL_CODES = 4;
  localparam int RELEASE_BITS = 20;
  localparam logic [7:0] ALL_FLAGS = 8'h7F;
  localparam int PRINT_LIMIT = 100;

  logic clk;
  logic rst_n;

  logic can_rx;
  logic tx_bit;
  logic tx_enable;

  logic remote_txd;
  logic remote_rxd;
  logic acker_txd;
  logic acker_rxd;

  // The remote is remote 0, the acker remote 1
  olive_sync_tb_harness #(
      .NAME            ("tb_top_modes"),
      .WATCHDOG_CLOCKS (WATCHDOG_CLOCKS),
      .REMOTES         (REMOTES),
      .DOM_TIMEOUT_CLKS(TX_TIMEOUT_CLKS)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (tx_bit),
      .i_tx_enable (tx_enable),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd({acker_txd, remote_txd}),
      .o_remote_rxd({acker_rxd, remote_rxd}),
      .o_bus_line  ()
  );

  // The remote sends; the acker only receives and acknowledges, so that frames are acknowledged
  // while the DUT listens only
  olive_sync_tb_remote_node #(
      .NAME("remote")
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  olive_sync_tb_remote_node #(
      .NAME("acker")
  ) u_acker (
      .i_rxd(acker_rxd),
      .o_txd(acker_txd)
  );

  int errors;
  int cases;
  int printed;

  task automatic fail(input string what);
    errors++;
    if (printed < PRINT_LIMIT) $display("ERROR %s at %0.0f ns", what, $realtime);
    printed++;
  endtask

  function automatic bit is_held(input op_mode_e which);
    return (which == MODE_LISTEN_ONLY) || (which == MODE_LOOPBACK_INTERNAL);
  endfunction

  function automatic bit is_loopback(input op_mode_e which);
    return (which == MODE_LOOPBACK_INTERNAL) || (which == MODE_LOOPBACK_EXTERNAL);
  endfunction

  // The node's data-link layer: the shared engine, mode-aware as the bit interface describes it.
  // It presents the next bit in the clock after o_sample_point; in the loopbacks it acknowledges
  // its own frames. A bench override drives a stuck level for the timeout checks.
  can_node_engine layer;
  logic layer_bit;
  logic layer_enable;
  bit override_on;
  logic override_bit;
  assign tx_bit = override_on ? override_bit : layer_bit;
  assign tx_enable = override_on ? 1'b1 : layer_enable;

  // Expected state and the checks of every clock
  op_mode_e mode_expected;
  bit mode_window;
  bit follow_checks;
  logic latched_bit_r;
  logic latched_enable_r;
  logic driven_bit_r;
  logic [1:0] mode_prev;
  logic [1:0] mode_prev2;
  bit tx_point_due;
  int mode_changes;
  int can_tx_checks;
  int bit_error_checks;
  int loopback_bits;
  int own_frame_resyncs;
  int resyncs_seen;
  int can_tx_dominant_clocks;
  int bus_dominant_clocks;
  // Clocks of a dominant bus while the node sends its own frame in LOOPBACK_INTERNAL
  int loopback_overlap_clocks;
  int bit_errors_seen;
  // Mid-frame write: the commit is due at the end of the bit with the eleventh recessive sample
  bit mid_frame_pending;
  op_mode_e mid_frame_old;
  op_mode_e mid_frame_new;
  bit mid_frame_due;
  int recessive_run;
  int mid_frame_bit_checks;
  bit mid_frame_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      layer.reset();
      layer_bit <= REC;
      layer_enable <= 1'b0;
      latched_bit_r <= REC;
      latched_enable_r <= 1'b0;
      driven_bit_r <= REC;
      mode_expected = MODE_NORMAL;
      mode_prev <= 2'(MODE_NORMAL);
      mode_prev2 <= 2'(MODE_NORMAL);
      tx_point_due <= 1'b0;
      recessive_run <= 0;
    end else begin
      if (!u_harness.can_tx) can_tx_dominant_clocks++;
      if (!u_harness.bus_line) bus_dominant_clocks++;
      if (!u_harness.bus_line && layer.transmitting() && (mode_expected == MODE_LOOPBACK_INTERNAL)) begin
        loopback_overlap_clocks++;
      end
      // o_mode changes only to start a bit: the transmit point follows in the next clock
      if (tx_point_due && !u_harness.tx_point) fail("o_mode changed away from the start of a bit");
      tx_point_due <= (u_harness.mode !== mode_prev);
      if (u_harness.mode !== mode_prev) mode_changes++;
      mode_prev  <= u_harness.mode;
      mode_prev2 <= mode_prev;
      if (!mode_window && !mid_frame_due && (u_harness.mode !== 2'(mode_expected))) begin
        fail($sformatf("o_mode %0d, expected %s", u_harness.mode, mode_expected.name()));
      end
      // In the held modes the pin never goes dominant, whatever the layer asks
      if ((is_held(
              mode_expected
          ) || is_held(
              op_mode_e'(u_harness.mode)
          )) && (u_harness.can_tx !== REC)) begin
        fail($sformatf("o_can_tx dominant in %s", mode_expected.name()));
      end
      if (follow_checks && !mode_window && !is_held(mode_expected)) begin
        can_tx_checks++;
        if (u_harness.can_tx !== driven_bit_r) begin
          fail($sformatf("o_can_tx %b, expected the latched bit %b", u_harness.can_tx, driven_bit_r
               ));
        end
      end
      if (u_harness.resync) begin
        resyncs_seen++;
        // While the node sends its frame every falling edge is its own echo
        if (layer.transmitting() && (layer.state == ST_FRAME)) own_frame_resyncs++;
      end
      if (u_harness.tx_point) begin
        latched_bit_r <= tx_bit;
        latched_enable_r <= tx_enable;
        driven_bit_r <= tx_bit;
        if (mid_frame_due) begin
          // The first clock of the bit after the commit bit carries the new mode
          mid_frame_bit_checks++;
          if ((u_harness.mode !== 2'(mid_frame_new)) || (mode_prev !== 2'(mid_frame_new))
              || (mode_prev2 !== 2'(mid_frame_old))) begin
            fail($sformatf(
                 "mid-frame write: o_mode %0d %0d %0d around the bit start, expected %s",
                 mode_prev2,
                 mode_prev,
                 u_harness.mode,
                 mid_frame_new.name()
                 ));
          end
          mode_expected = mid_frame_new;
          mid_frame_due <= 1'b0;
          mid_frame_pending <= 1'b0;
          mid_frame_done <= 1'b1;
        end
      end
      if (u_harness.bit_error) bit_errors_seen++;
      if (u_harness.bit_error && !u_harness.sample_point)
        fail("o_bit_error without o_sample_point");
      if (u_harness.sample_point) begin
        bit   expected_error;
        logic next_bit;
        logic next_enable;
        int   run;
        run = (u_harness.sampled_bit == REC) ? recessive_run + 1 : 0;
        recessive_run <= run;
        if (follow_checks && !mode_window) begin
          bit_error_checks++;
          expected_error = (mode_expected != MODE_LISTEN_ONLY) && latched_enable_r
              && (latched_bit_r != u_harness.sampled_bit);
          if (u_harness.bit_error !== expected_error) begin
            fail($sformatf(
                 "o_bit_error %b, expected %b in %s (latched %b enable %b, sampled %b)",
                 u_harness.bit_error,
                 expected_error,
                 mode_expected.name(),
                 latched_bit_r,
                 latched_enable_r,
                 u_harness.sampled_bit
                 ));
          end
          if (mode_expected == MODE_LOOPBACK_INTERNAL) begin
            loopback_bits++;
            if (u_harness.sampled_bit !== latched_bit_r) begin
              fail($sformatf("loopback: sampled %b, sent %b", u_harness.sampled_bit, latched_bit_r
                   ));
            end
          end
        end
        if (mid_frame_pending) begin
          mid_frame_bit_checks++;
          if (u_harness.mode !== 2'(mid_frame_old)) begin
            fail($sformatf("mid-frame write: o_mode %0d before the bus was idle", u_harness.mode));
          end
          if (run == BUS_IDLE_BITS) mid_frame_due <= 1'b1;
        end
        layer.on_sample(u_harness.sampled_bit);
        next_bit = layer.next_bit;
        next_enable = layer.next_enable;
        if (is_loopback(
                mode_expected
            ) && (layer.state == ST_ACK_SLOT) && layer.transmitting()) begin
          next_bit = DOM;
          next_enable = 1'b1;
        end
        layer_bit <= next_bit;
        layer_enable <= next_enable;
      end
    end
  end

  can_trace_log bus_log;
  int seed;
  string outdir;
  real loop_ns;

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  task automatic wait_quiet(input string what, input int frames);
    int waited;
    waited = 0;
    while (!(u_remote.engine.quiet() && u_acker.engine.quiet() && layer.quiet())) begin
      wait_bits(1);
      waited++;
      if (waited > FRAME_WAIT_BITS * frames) begin
        fail($sformatf(
             "%s: traffic did not finish (remote %s, acker %s, layer %s)",
             what,
             u_remote.engine.state.name(),
             u_acker.engine.state.name(),
             layer.state.name()
             ));
        return;
      end
    end
  endtask

  task automatic expect_reg(input logic [ADDR_W-1:0] addr, input logic [7:0] mask,
                            input logic [7:0] expected, input string what);
    logic [7:0] value;
    u_harness.read_reg(addr, value);
    cases++;
    if ((value & mask) !== expected) begin
      fail($sformatf(
           "%s: register %02h reads %02h, expected %02h under mask %02h",
           what,
           addr,
           value,
           expected,
           mask
           ));
    end
  endtask

  task automatic expect_active_mode(input op_mode_e expected, input string what);
    expect_reg(ADDR_ACTIVE_MODE, 8'hFF, 8'(expected), {what, ": ACTIVE_MODE"});
    expect_reg(ADDR_STATUS2, 8'h03 << STATUS2_MODE_LSB, 8'(expected) << STATUS2_MODE_LSB, {
               what, ": STATUS2 mode"});
    cases++;
    if (u_harness.mode !== 2'(expected)) fail($sformatf("%s: o_mode %0d", what, u_harness.mode));
  endtask

  // Writes SHADOW_MODE on the idle bus and follows the commit
  task automatic commit_mode(input op_mode_e new_mode);
    int waited;
    u_harness.write_reg(ADDR_FLAGS, ALL_FLAGS);
    mode_window = 1'b1;
    u_harness.write_reg(ADDR_SHADOW_MODE, 8'(new_mode));
    // The same mode again changes no pin: give the commit time to come
    if (new_mode == mode_expected) wait_bits(4);
    waited = 0;
    while ((u_harness.mode !== 2'(new_mode)) && (waited < COMMIT_WAIT_BITS * BIT_CLOCKS)) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);
    mode_expected = new_mode;
    mode_window   = 1'b0;
    cases++;
    if (u_harness.mode !== 2'(new_mode)) fail($sformatf("%s never committed", new_mode.name()));
    wait_bits(2);
    expect_active_mode(new_mode, $sformatf("commit of %s", new_mode.name()));
    expect_reg(ADDR_FLAGS, 8'h18, 8'h10, $sformatf("flags after %s", new_mode.name()));
  endtask

  task automatic check_frames(input string what, input can_frame sent[$], input int first_sent,
                              input can_frame received[$], input int first_received);
    int count;
    count = sent.size() - first_sent;
    cases++;
    if (received.size() - first_received != count) begin
      fail($sformatf(
           "%s: %0d frames sent, %0d received", what, count, received.size() - first_received));
      return;
    end
    for (int i = 0; i < count; i++) begin
      cases++;
      if (!received[first_received+i].equals(sent[first_sent+i])) begin
        fail($sformatf(
             "%s: sent %s, received %s",
             what,
             sent[first_sent+i].to_string(),
             received[first_received+i].to_string()
             ));
      end
    end
  endtask

  // Results
  int layer_try_errors;
  int layer_expected_errors;
  int listen_resyncs;
  int listen_frames;
  int loopback_bus_dominant;
  int mid_frame_reads;
  int refused_count;
  int release_clocks[4];
  int timeout_flags;
  int unrelated_frames;

  // A frame from the layer in the current mode: on the bus (NORMAL, LOOPBACK_EXTERNAL) or not
  task automatic layer_frame(input can_frame frame, input bit on_bus);
    int sent_before;
    int remote_before;
    int acker_before;
    int bus_before;
    int can_tx_before;
    int own_before;
    sent_before = layer.sent.size();
    remote_before = u_remote.engine.received.size();
    acker_before = u_acker.engine.received.size();
    bus_before = bus_dominant_clocks;
    can_tx_before = can_tx_dominant_clocks;
    own_before = own_frame_resyncs;
    layer.log = on_bus ? bus_log : null;
    layer.queue_frame(frame);
    wait_quiet({mode_expected.name(), " frame"}, 1);
    cases++;
    if ((layer.sent.size() != sent_before + 1) || !layer.sent[$].equals(frame)) begin
      fail($sformatf("%s: the layer did not complete %s", mode_expected.name(), frame.to_string()));
    end
    if (own_frame_resyncs != own_before) begin
      fail($sformatf(
           "%s: %0d resyncs on the node's own echoes",
           mode_expected.name(),
           own_frame_resyncs - own_before
           ));
    end
    if (on_bus) begin
      check_frames({mode_expected.name(), " to remote"}, layer.sent, sent_before,
                   u_remote.engine.received, remote_before);
      check_frames({mode_expected.name(), " to acker"}, layer.sent, sent_before,
                   u_acker.engine.received, acker_before);
    end else begin
      cases++;
      if ((bus_dominant_clocks != bus_before) || (can_tx_dominant_clocks != can_tx_before)) begin
        fail($sformatf(
             "%s: bus dominant %0d clocks, o_can_tx dominant %0d clocks",
             mode_expected.name(),
             bus_dominant_clocks - bus_before,
             can_tx_dominant_clocks - can_tx_before
             ));
      end
      if ((u_remote.engine.received.size() != remote_before)
          || (u_acker.engine.received.size() != acker_before)) begin
        fail($sformatf("%s: the frame reached the bus", mode_expected.name()));
      end
    end
    layer.log = null;
  endtask

  function automatic void worst_frames(ref can_frame frames[$]);
    frames.delete();
    frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h0000000000000000));
    frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'hFFFFFFFFFFFFFFFF));
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    frames.push_back(make_frame(1'b0, 'h2AA, 1'b1, 0, 64'h0));
  endfunction

  task automatic scenario_loopback_internal();
    can_frame frames[$];
    int sent_before;
    int layer_received_before;
    int acker_before;
    commit_mode(MODE_LOOPBACK_INTERNAL);
    layer_frame(random_frame(1'b1), 1'b0);
    // Its own frame again while the remote sends unrelated frames on the pin
    frames.delete();
    for (int i = 0; i < UNRELATED_FRAMES; i++) frames.push_back(random_frame(1'b1));
    sent_before = u_remote.engine.sent.size();
    acker_before = u_acker.engine.received.size();
    layer_received_before = layer.received.size();
    foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
    wait_bits($urandom_range(30, 2));
    layer.queue_frame(random_frame(1'b1));
    wait_quiet("loopback with unrelated traffic", UNRELATED_FRAMES + 1);
    check_frames("unrelated traffic to acker", u_remote.engine.sent, sent_before,
                 u_acker.engine.received, acker_before);
    cases++;
    if (loopback_overlap_clocks == 0) fail("loopback: the unrelated traffic never overlapped");
    unrelated_frames = u_remote.engine.sent.size() - sent_before;
    cases++;
    if (layer.received.size() != layer_received_before) begin
      fail("loopback: the layer received traffic from the pin");
    end
  endtask

  task automatic scenario_listen_only();
    can_frame frames[$];
    int errors_before;
    int sent_before;
    int received_before;
    int acker_before;
    int bus_before;
    int resyncs_before;
    commit_mode(MODE_LISTEN_ONLY);
    // The layer asks to send: nothing reaches the bus, no bit error; it gives up after a while
    bus_before = bus_dominant_clocks;
    errors_before = layer.error_count;
    layer.report_errors = 1'b0;
    layer.queue_frame(random_frame(1'b1));
    wait_bits(LISTEN_TRY_BITS);
    layer.tx_queue.delete();
    wait_quiet("listen-only send attempt", 1);
    layer.report_errors = 1'b1;
    layer_try_errors = layer.error_count - errors_before;
    // The model counts its lost start of frame as an error: expected here, not a DUT failure
    layer_expected_errors += layer_try_errors;
    cases++;
    if (layer_try_errors == 0) fail("listen-only: the layer never tried to send");
    if (bus_dominant_clocks != bus_before) begin
      fail($sformatf("listen-only: bus dominant %0d clocks", bus_dominant_clocks - bus_before));
    end
    // Frames from a remote node at +1 % and -1 %, acknowledged by the acker
    resyncs_before = resyncs_seen;
    for (int phase = 0; phase < 2; phase++) begin
      u_remote.set_ppm(OFFSET_PPM[phase]);
      wait_bits(2);
      worst_frames(frames);
      for (int i = frames.size(); i < LISTEN_FRAMES; i++) frames.push_back(random_frame(1'b1));
      sent_before = u_remote.engine.sent.size();
      received_before = layer.received.size();
      acker_before = u_acker.engine.received.size();
      foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
      wait_quiet("listen-only reception", frames.size());
      check_frames($sformatf("listen-only at %0.0f ppm", OFFSET_PPM[phase]), u_remote.engine.sent,
                   sent_before, layer.received, received_before);
      check_frames("listen-only traffic to acker", u_remote.engine.sent, sent_before,
                   u_acker.engine.received, acker_before);
      listen_frames += layer.received.size() - received_before;
    end
    u_remote.set_ppm(0.0);
    listen_resyncs = resyncs_seen - resyncs_before;
    cases++;
    // The node never drives: every remote edge is used for synchronization
    if (listen_resyncs == 0) fail("listen-only: no resync on remote frames at +/-1 %");
  endtask

  task automatic scenario_mid_frame_write();
    can_frame frame;
    int sent_before;
    int acker_before;
    logic [7:0] value;
    commit_mode(MODE_NORMAL);
    frame = make_frame(1'b1, 'h0ABCDEF1, 1'b0, 8, {$urandom(), $urandom()});
    sent_before = layer.sent.size();
    acker_before = u_acker.engine.received.size();
    layer.log = bus_log;
    u_harness.write_reg(ADDR_FLAGS, ALL_FLAGS);
    layer.queue_frame(frame);
    while (!((layer.state == ST_FRAME) && layer.transmitting() && (layer.tx_pos > MID_FRAME_BIT)))
      @(posedge clk);
    mid_frame_old  = MODE_NORMAL;
    mid_frame_new  = MODE_LISTEN_ONLY;
    mid_frame_done = 1'b0;
    u_harness.write_reg(ADDR_SHADOW_MODE, 8'(MODE_LISTEN_ONLY));
    mid_frame_pending = 1'b1;
    // ACTIVE_MODE read back to back until the bus has been recessive for a while
    while (!((layer.state != ST_FRAME) && (recessive_run >= READS_STOP_RECESSIVE))) begin
      u_harness.read_reg(ADDR_ACTIVE_MODE, value);
      mid_frame_reads++;
      cases++;
      if (value !== 8'(MODE_NORMAL)) begin
        fail($sformatf("mid-frame write: ACTIVE_MODE %02h before the bus was idle", value));
      end
    end
    wait_quiet("mid-frame write frame", 1);
    wait_bits(6);
    layer.log = null;
    cases++;
    if (!mid_frame_done) fail("mid-frame write: the commit after 11 recessive bits never came");
    mid_frame_pending = 1'b0;
    mid_frame_due = 1'b0;
    mode_expected = MODE_LISTEN_ONLY;
    check_frames("frame around a mode write", layer.sent, sent_before, u_acker.engine.received,
                 acker_before);
    expect_active_mode(MODE_LISTEN_ONLY, "after the mid-frame write");
    expect_reg(ADDR_FLAGS, 8'h18, 8'h10, "flags after the mid-frame write");
  endtask

  task automatic scenario_illegal_codes();
    logic [7:0] codes[ILLEGAL_CODES];
    logic [7:0] count_before;
    logic [7:0] count_after;
    op_mode_e kept;
    kept = mode_expected;
    codes[0] = 8'(MODE_MAX + 1);
    codes[1] = 8'hFF;
    codes[2] = 8'h80 | 8'(MODE_LOOPBACK_INTERNAL);
    codes[3] = 8'($urandom_range(254, MODE_MAX + 2));
    foreach (codes[i]) begin
      u_harness.read_reg(ADDR_CONFIG_REFUSED_COUNT, count_before);
      u_harness.write_reg(ADDR_FLAGS, ALL_FLAGS);
      u_harness.write_reg(ADDR_SHADOW_MODE, codes[i]);
      expect_reg(ADDR_STATUS, 8'h01 << STATUS_SHADOW_VALID, 8'h00, $sformatf(
                 "SHADOW_VALID with mode code %02h", codes[i]));
      wait_bits(COMMIT_WAIT_BITS);
      expect_reg(ADDR_FLAGS, 8'h18, 8'h08, $sformatf("flags after mode code %02h", codes[i]));
      expect_reg(ADDR_STATUS, 8'h01 << STATUS_SHADOW_PENDING, 8'h00, $sformatf(
                 "SHADOW_PENDING after the refused code %02h", codes[i]));
      expect_reg(ADDR_SHADOW_MODE, 8'hFF, codes[i], "the shadow keeps the refused code");
      u_harness.read_reg(ADDR_CONFIG_REFUSED_COUNT, count_after);
      cases++;
      if (count_after != count_before + 8'd1) begin
        fail($sformatf("CONFIG_REFUSED_COUNT %0d after %0d", count_after, count_before));
      end
      expect_active_mode(kept, $sformatf("mode kept after code %02h", codes[i]));
      refused_count++;
    end
    // A legal code makes the shadow valid again
    commit_mode(kept);
    expect_reg(ADDR_STATUS, 8'h01 << STATUS_SHADOW_VALID, 8'h01 << STATUS_SHADOW_VALID,
               "SHADOW_VALID after a legal code");
  endtask

  // Stuck dominant transmit bit: released after TX_TIMEOUT_CLKS + 1 clocks where the transmit level
  // can be dominant; the release ends at a transmit point with a recessive bit
  task automatic timeout_case(input int index, input op_mode_e which);
    int run;
    int longest;
    int waited;
    int dominant_samples;
    logic [7:0] value;
    bit applies;
    int layer_errors_before;
    applies = (which != MODE_LISTEN_ONLY);
    commit_mode(which);
    // The layer decodes the stuck bus as broken frames: its complaints are expected here
    layer_errors_before = layer.error_count;
    layer.report_errors = 1'b0;
    u_remote.reset_node();
    u_acker.reset_node();
    u_harness.write_reg(ADDR_FLAGS, ALL_FLAGS);
    follow_checks = 1'b0;
    @(posedge clk);
    while (!u_harness.sample_point) @(posedge clk);
    @(negedge clk);
    override_bit = DOM;
    override_on = 1'b1;
    run = 0;
    longest = 0;
    dominant_samples = 0;
    for (waited = 0; waited < RELEASE_BITS * BIT_CLOCKS; waited++) begin
      @(posedge clk);
      if (!u_harness.can_tx) run++;
      else run = 0;
      if (run > longest) longest = run;
      if (u_harness.sample_point && (u_harness.sampled_bit == DOM)) dominant_samples++;
    end
    release_clocks[index] = longest;
    cases++;
    if ((which == MODE_NORMAL) || (which == MODE_LOOPBACK_EXTERNAL)) begin
      if (longest != TX_TIMEOUT_CLKS + 1) begin
        fail($sformatf(
             "%s: o_can_tx dominant for %0d clocks, expected %0d",
             which.name(),
             longest,
             TX_TIMEOUT_CLKS + 1
             ));
      end
    end else if (longest != 0) begin
      fail($sformatf("%s: o_can_tx dominant for %0d clocks", which.name(), longest));
    end
    // The loop carries the transmit level, so its dominant run and release show in the samples
    if (which == MODE_LOOPBACK_INTERNAL) begin
      cases++;
      if ((dominant_samples == 0) || (dominant_samples > TX_TIMEOUT_CLKS / BIT_CLOCKS + 1)) begin
        fail($sformatf(
             "loopback: %0d dominant samples for a run of %0d clocks",
             dominant_samples,
             TX_TIMEOUT_CLKS + 1
             ));
      end
    end
    expect_reg(ADDR_STATUS, 8'h01 << STATUS_TX_DOM_RELEASE,
               applies ? (8'h01 << STATUS_TX_DOM_RELEASE) : 8'h00, $sformatf(
               "%s: TX_DOM_RELEASE while stuck", which.name()));
    expect_reg(ADDR_FLAGS, 8'h01 << FLAG_TX_DOM_TIMEOUT,
               applies ? (8'h01 << FLAG_TX_DOM_TIMEOUT) : 8'h00, $sformatf(
               "%s: TX_DOM_TIMEOUT flag", which.name()));
    if (applies) timeout_flags++;
    // A recessive bit ends the release; then a single dominant bit drives normally
    @(posedge clk);
    while (!u_harness.sample_point) @(posedge clk);
    @(negedge clk);
    override_bit = REC;
    wait_bits(3);
    expect_reg(ADDR_STATUS, 8'h01 << STATUS_TX_DOM_RELEASE, 8'h00, $sformatf(
               "%s: TX_DOM_RELEASE after a recessive bit", which.name()));
    @(posedge clk);
    while (!u_harness.sample_point) @(posedge clk);
    // The other nodes would take the single dominant bit for a start of frame
    u_remote.reset_node();
    u_acker.reset_node();
    @(negedge clk);
    override_bit = DOM;
    @(posedge clk);
    while (!u_harness.sample_point) @(posedge clk);
    @(negedge clk);
    override_bit = REC;
    run = 0;
    longest = 0;
    for (waited = 0; waited < 3 * BIT_CLOCKS; waited++) begin
      @(posedge clk);
      if (!u_harness.can_tx) run++;
      else run = 0;
      if (run > longest) longest = run;
    end
    cases++;
    if (((which == MODE_NORMAL) || (which == MODE_LOOPBACK_EXTERNAL)) != (longest > 0)) begin
      fail($sformatf(
           "%s: one dominant bit after the release drove o_can_tx for %0d clocks",
           which.name(),
           longest
           ));
    end
    override_on = 1'b0;
    wait_bits(SETTLE_BITS);
    layer.reset();
    layer_expected_errors += layer.error_count - layer_errors_before;
    layer.report_errors = 1'b1;
    @(posedge clk);
    follow_checks = 1'b1;
  endtask

  initial begin
    int  dut_share;
    real other_part;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    printed = 0;
    layer = new("dut");
    layer_try_errors = 0;
    layer_expected_errors = 0;
    listen_frames = 0;
    mid_frame_reads = 0;
    refused_count = 0;
    timeout_flags = 0;
    unrelated_frames = 0;
    mode_window = 1'b0;
    follow_checks = 1'b1;
    override_on = 1'b0;
    override_bit = REC;
    mid_frame_pending = 1'b0;
    mid_frame_due = 1'b0;
    mid_frame_done = 1'b0;
    mode_changes = 0;
    can_tx_checks = 0;
    bit_error_checks = 0;
    loopback_bits = 0;
    own_frame_resyncs = 0;
    resyncs_seen = 0;
    can_tx_dominant_clocks = 0;
    bus_dominant_clocks = 0;
    loopback_overlap_clocks = 0;
    bit_errors_seen = 0;
    rst_n = 1'b0;
    bus_log = new();
    #1;
    u_remote.engine.log = bus_log;
    loop_ns = real'($urandom_range(LOOP_MAX_NS, LOOP_MIN_NS));
    dut_share = $urandom_range(3, 1);
    u_harness.set_loop_split(loop_ns, dut_share);
    // The acker sits where the remote does
    other_part = loop_ns * (4 - dut_share) / 16.0;
    u_harness.set_remote_delays(ACKER_INDEX, other_part, other_part);
    u_harness.set_remote_cable(ACKER_INDEX, other_part);
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_modes.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);
    expect_active_mode(MODE_NORMAL, "after reset");
    expect_reg(ADDR_STATUS2, 8'hFF, STATUS2_RESET_VALUE, "STATUS2 after reset");

    // NORMAL and LOOPBACK_EXTERNAL: the frame on the bus
    layer_frame(random_frame(1'b1), 1'b1);
    commit_mode(MODE_LOOPBACK_EXTERNAL);
    layer_frame(random_frame(1'b1), 1'b1);
    scenario_loopback_internal();
    scenario_listen_only();
    scenario_mid_frame_write();
    scenario_illegal_codes();

    // Reset in operation: back to NORMAL at once
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cases++;
    if (u_harness.mode !== 2'(MODE_NORMAL))
      fail($sformatf("o_mode %0d after reset", u_harness.mode));
    wait_bits(SETTLE_BITS);
    expect_active_mode(MODE_NORMAL, "after reset in operation");
    layer_frame(random_frame(1'b0), 1'b1);

    // The bus trace ends here: the stuck-dominant cases are no frames
    u_harness.close_trace();
    u_remote.engine.log = null;
    if (!bus_log.write({outdir, "/tb_top_modes.frames"})) fail("cannot write the frames file");
    timeout_case(0, MODE_NORMAL);
    timeout_case(1, MODE_LOOPBACK_EXTERNAL);
    timeout_case(2, MODE_LOOPBACK_INTERNAL);
    timeout_case(3, MODE_LISTEN_ONLY);

    errors += layer.error_count - layer_expected_errors + u_remote.engine.error_count + u_acker.engine.error_count;
    cases += can_tx_checks + bit_error_checks + loopback_bits + mid_frame_bit_checks;
    $write("FIGURE tb_top_modes mode_changes=%0d can_tx_checks=%0d bit_error_checks=%0d ",
           mode_changes, can_tx_checks, bit_error_checks);
    $write("loopback_bits_equal=%0d unrelated_frames=%0d overlap=%0d clocks ", loopback_bits,
           unrelated_frames, loopback_overlap_clocks);
    $write("listen_only_frames=%0d (+/-1 %%) ", listen_frames);
    $write("listen_only_resyncs=%0d own_echo_resyncs=%0d target=0 mid_frame_reads=%0d ",
           listen_resyncs, own_frame_resyncs, mid_frame_reads);
    $write("refused_codes=%0d tx_release_clocks=%0d,%0d,%0d,%0d (NORMAL,LB_EXT,LB_INT,LISTEN; ",
           refused_count, release_clocks[0], release_clocks[1], release_clocks[2],
           release_clocks[3]);
    $display("expected %0d,%0d,0,0) loop=%0.0f ns", TX_TIMEOUT_CLKS + 1, TX_TIMEOUT_CLKS + 1,
             loop_ns);
    $display("RESULT tb_top_modes cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_modes failed");
  end

  // Assertions

  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(u_harness.mode))
  else $error("o_mode unknown");

  a_sampled_known :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.sample_point |-> !$isunknown(
      u_harness.sampled_bit
  ))
  else $error("o_sampled_bit unknown at a sample point");

endmodule
