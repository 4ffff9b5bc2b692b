// Synchronization statistics of olive_sync_top against pin-level counts and the specification:
// phase-error extremes with a remote node 1 % fast and 1 % slow, hard-sync, resync, bit-error and
// loop-delay registers, CLEAR_COUNTERS over the whole snapshot range, counter saturation, the
// listen-only mode, and reset in operation.
`timescale 1ns / 1ps
module tb_top_diagnostics;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_QUANTA = SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                              + DEFAULT_PHASE_SEG2;
  localparam int BIT_CLOCKS = BIT_QUANTA * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int REMOTES = 2;
  localparam int REMOTE_INDEX = 0;
  localparam int ACKER_INDEX = 1;
  localparam real FAST_PPM = 10000.0;
  localparam real SLOW_PPM = -10000.0;
  localparam int RANDOM_FRAMES = 8;
  localparam int NORMAL_FRAMES = 4;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int POLL_LIMIT = 50;
  localparam int WATCHDOG_CLOCKS = 6_000_000;
  // The DUT's own loop: TXD, cable both ways and RXD; the remote's own loop is zero in the
  // statistics phases, so the first resync after its SOF is late by one of its clocks only
  localparam real DUT_TXD_NS = 50.0;
  localparam real DUT_RXD_NS = 50.0;
  localparam real DUT_CABLE_NS = 25.0;
  localparam int CLOCK_PS = 25_000;
  localparam int PS_PER_NS = 1000;
  // Remote own loop that makes the first edge after its SOF later than SJW x P
  localparam real REMOTE_LONG_PART_NS = 112.5;
  // Drift of a 1 % node over the longest run between edges that stuffing allows (10 bits), in
  // clocks, and the bounds the specification gives for the extremes: the drift, one clock of
  // synchronizer uncertainty, and one remote clock for its restart on its own SOF echo
  localparam int STUFF_EDGE_GAP_MAX = 10;
  localparam real DRIFT_CLOCKS = STUFF_EDGE_GAP_MAX * BIT_CLOCKS * 0.01;
  localparam int EARLY_GROWN_MAX = -7;
  localparam int EARLY_BOUND = -9;
  localparam int LATE_QUIET_BOUND = 2;
  localparam int LATE_GROWN_MIN = 7;
  localparam int LATE_BOUND = 11;
  // The acknowledging node corrects in whole quanta and leaves an edge in its SYNC_SEG alone, so
  // behind a slow remote its acknowledge may come up to P - 1 clocks early
  localparam int EARLY_QUIET_BOUND = -(DEFAULT_PRESCALER - 1) - 1;
  // Snapshot range 0x18..0x2F: twelve registers, 24 bytes, read in three frames
  localparam int SNAP_BYTES = int'(ADDR_SNAPSHOT_LAST) - int'(ADDR_SNAPSHOT_FIRST) + 1;
  localparam int SPI_FRAME_BYTES = DEFAULT_SPI_MAX_BYTES;
  localparam int COUNT16_MAX = 16'hFFFF;
  localparam int COUNT8_MAX = 8'hFF;
  localparam int SATURATE_EXTRA = 8;
  localparam int COUNT8_EVENTS = COUNT8_MAX + SATURATE_EXTRA;
  // Shortest legal bit for the 16-bit saturation runs: P = 1, 1 + 1 + 1 + 2 quanta, SJW 1
  localparam int SHORT_BIT_CLOCKS = 5;
  localparam int SHORT_RUN_CLOCKS_MAX = 1_200_000;
  // The registers of the snapshot range: 16-bit ones by their low byte, and the 8-bit ones
  localparam int WIDE_COUNT = 10;
  localparam logic [ADDR_W-1:0] WIDE_REGISTERS[WIDE_COUNT] = '{
      ADDR_BIT_ERROR_COUNT_LO,
      ADDR_RESYNC_LIMITED_COUNT_LO,
      ADDR_PHASE_ERROR_LAST_LO,
      ADDR_PHASE_ERROR_MAX_LO,
      ADDR_PHASE_ERROR_LATE_MAX_LO,
      ADDR_PHASE_ERROR_EARLY_MAX_LO,
      ADDR_RESYNC_COUNT_LO,
      ADDR_HARD_SYNC_COUNT_LO,
      ADDR_LOOP_DELAY_LAST_LO,
      ADDR_LOOP_DELAY_MAX_LO
  };
  localparam int NARROW_COUNT = 4;
  localparam logic [ADDR_W-1:0] NARROW_REGISTERS[NARROW_COUNT] = '{
      ADDR_SPI_DROP_COUNT,
      ADDR_CONFIG_REFUSED_COUNT,
      ADDR_LOCKED_WRITE_COUNT,
      ADDR_SPI_CRC_ERROR_COUNT
  };
  localparam logic [7:0] CONTROL_CLEAR = 8'h01 << CONTROL_CLEAR_COUNTERS;
  localparam logic [7:0] CONTROL_LOCK_BIT = 8'h01 << CONTROL_LOCK;
  localparam logic [7:0] CONTROL_CRC_BIT = 8'h01 << CONTROL_SPI_CRC_EN;
  localparam logic [7:0] STATUS_PENDING_BIT = 8'h01 << STATUS_SHADOW_PENDING;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side; the receive pin can be driven by the bench instead of the transceiver
  logic dut_rxd;
  bit   rx_override;
  logic override_level;
  logic remote_txd;
  logic remote_rxd;
  logic acker_txd;
  logic acker_rxd;

  assign can_rx = rx_override ? override_level : dut_rxd;

  // The remote is remote 0, the acker remote 1
  olive_sync_tb_harness #(
      .NAME           ("tb_top_diagnostics"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .STREAM         (1'b1),
      .REMOTES        (REMOTES)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (dut_rxd),
      .i_remote_txd({acker_txd, remote_txd}),
      .o_remote_rxd({acker_rxd, remote_rxd}),
      .o_bus_line  ()
  );

  // The node whose frames are measured
  olive_sync_tb_remote_node #(
      .NAME("remote")
  ) u_remote (
      .i_rxd(remote_rxd),
      .o_txd(remote_txd)
  );

  // A third node at the nominal rate that acknowledges while the DUT listens only
  olive_sync_tb_remote_node #(
      .NAME("acker")
  ) u_acker (
      .i_rxd(acker_rxd),
      .o_txd(acker_txd)
  );

  // Pin-level counts since the last CLEAR_COUNTERS (or reset)
  int hard_sync_pins;
  int resync_pins;
  int bit_error_pins;
  bit zero_pins;

  always @(posedge clk) begin
    if (!rst_n || zero_pins) begin
      hard_sync_pins <= 0;
      resync_pins <= 0;
      bit_error_pins <= 0;
    end else begin
      if (u_harness.hard_sync) hard_sync_pins <= hard_sync_pins + 1;
      if (u_harness.resync) resync_pins <= resync_pins + 1;
      if (u_harness.bit_error) bit_error_pins <= bit_error_pins + 1;
    end
  end

  // Phase error of every applied correction, measured at the pins: the interval between two
  // sample points that holds an o_resync, minus N. A full correction moves the next sample point
  // by exactly the phase error e (late and early alike); every edge here is within SJW x P.
  int interval_clocks;
  bit interval_valid;
  bit interval_resync;
  bit interval_hard_sync;
  bit measuring;
  int corrections;
  int correction_min;
  int correction_max;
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
          if (phase_clocks < correction_min) correction_min = phase_clocks;
          if (phase_clocks > correction_max) correction_max = phase_clocks;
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
  int seed;
  string outdir;
  logic [7:0] snapshot[SNAP_BYTES];
  int remote_sent_index;
  int dut_received_index;
  int dut_sent_index;
  int remote_received_index;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  task automatic check(input bit condition, input string what);
    cases++;
    if (!condition) fail(what);
  endtask

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  task automatic wait_quiet(input string what, input int frames);
    int waited;
    waited = 0;
    while (!(u_remote.engine.quiet() && u_harness.u_stream.engine.quiet() && u_acker.engine.quiet())) begin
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
  endtask

  // The whole snapshot range, 0x18..0x2F
  task automatic read_snapshot();
    logic [63:0] data;
    for (int first = 0; first < SNAP_BYTES; first += SPI_FRAME_BYTES) begin
      u_harness.spi_read(ADDR_SNAPSHOT_FIRST + ADDR_W'(first), SPI_FRAME_BYTES, data);
      for (int i = 0; i < SPI_FRAME_BYTES; i++) snapshot[first+i] = data[8*i+:8];
    end
  endtask

  function automatic int snap8(input logic [ADDR_W-1:0] addr);
    return int'(snapshot[int'(addr)-int'(ADDR_SNAPSHOT_FIRST)]);
  endfunction

  function automatic int snap16(input logic [ADDR_W-1:0] addr);
    return snap8(addr) | (snap8(addr + 1) << 8);
  endfunction

  function automatic int snap16_signed(input logic [ADDR_W-1:0] addr);
    return int'($signed(16'(snap16(addr))));
  endfunction

  // CLEAR_COUNTERS on a quiet bus, with the pin counts and the measured extremes
  task automatic clear_counters();
    u_harness.spi_write(ADDR_CONTROL, 1, {56'h0, CONTROL_CLEAR});
    @(posedge clk);
    zero_pins <= 1'b1;
    @(posedge clk);
    zero_pins <= 1'b0;
    corrections = 0;
    correction_min = 0;
    correction_max = 0;
  endtask

  // Shadow write, then wait until the commit at an idle bit end has cleared pending
  task automatic configure(input logic [ADDR_W-1:0] addr, input int num_bytes,
                           input logic [63:0] data, input string what);
    logic [7:0] status;
    u_harness.spi_write(addr, num_bytes, data);
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      u_harness.read_reg(ADDR_STATUS, status);
      if ((status & STATUS_PENDING_BIT) == 0) return;
    end
    fail($sformatf("%s: shadow still pending", what));
  endtask

  task automatic set_mode(input op_mode_e new_mode);
    logic [7:0] status2;
    configure(ADDR_SHADOW_MODE, 1, {56'h0, 8'(new_mode)}, "mode change");
    u_harness.read_reg(ADDR_STATUS2, status2);
    check(u_harness.mode == new_mode, $sformatf(
          "o_mode %0d after committing mode %0d", u_harness.mode, new_mode));
    check(status2[STATUS2_MODE_LSB+:2] == new_mode, $sformatf(
          "STATUS2 mode %0d after committing mode %0d", status2[STATUS2_MODE_LSB+:2], new_mode));
    // The bit-stream model does not know the mode: in LISTEN_ONLY its acknowledge never reaches
    // the pin, which the assertion below checks instead
    u_harness.u_stream.check_can_tx = (new_mode == MODE_NORMAL);
  endtask

  task automatic set_delays(input real remote_part_ns);
    u_harness.set_dut_delays(DUT_TXD_NS, DUT_RXD_NS);
    u_harness.set_dut_cable(DUT_CABLE_NS);
    u_harness.set_remote_delays(REMOTE_INDEX, remote_part_ns, remote_part_ns);
    u_harness.set_remote_cable(REMOTE_INDEX, remote_part_ns);
    u_harness.set_remote_delays(ACKER_INDEX, 0.0, 0.0);
    u_harness.set_remote_cable(ACKER_INDEX, 0.0);
  endtask

  function automatic int own_loop_clocks();
    longint loop_ps;
    loop_ps = longint'((DUT_TXD_NS + DUT_RXD_NS + 2.0 * DUT_CABLE_NS) * PS_PER_NS);
    return int'(loop_ps / CLOCK_PS);
  endfunction

  // Frames each node sent since the last call must be what the other received, in order
  task automatic check_delivery(input string what);
    int sent_count;
    sent_count = u_remote.engine.sent.size() - remote_sent_index;
    check(u_harness.u_stream.engine.received.size() - dut_received_index == sent_count, $sformatf(
          "%s: remote sent %0d frames, the DUT received %0d",
          what,
          sent_count,
          u_harness.u_stream.engine.received.size() - dut_received_index
          ));
    for (int i = 0; i < sent_count; i++) begin
      int received_slot;
      received_slot = dut_received_index + i;
      check(
          (received_slot < u_harness.u_stream.engine.received.size()) &&
                u_harness.u_stream.engine.received[received_slot].equals(
          u_remote.engine.sent[remote_sent_index+i]), $sformatf(
          "%s: remote frame %0d not received by the DUT", what, i));
    end
    sent_count = u_harness.u_stream.engine.sent.size() - dut_sent_index;
    for (int i = 0; i < sent_count; i++) begin
      int received_slot;
      received_slot = remote_received_index + i;
      check(
          (received_slot < u_remote.engine.received.size()) &&
                u_remote.engine.received[received_slot].equals(
          u_harness.u_stream.engine.sent[dut_sent_index+i]), $sformatf(
          "%s: DUT frame %0d not received by the remote", what, i));
    end
    remote_sent_index = u_remote.engine.sent.size();
    dut_received_index = u_harness.u_stream.engine.received.size();
    dut_sent_index = u_harness.u_stream.engine.sent.size();
    remote_received_index = u_remote.engine.received.size();
  endtask

  // Remote frames only: worst-case stuffing patterns (ten bits between edges) and random ones
  task automatic send_remote_frames(input int random_count);
    can_frame frames[$];
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    frames.push_back(make_frame(1'b0, 'h000, 1'b0, 8, 64'h83E0F83E0F83E0F8));
    frames.push_back(make_frame(1'b1, 'h1FBFFFFF, 1'b0, 8, 64'h83C1E0F0783C1E0F));
    frames.push_back(make_frame(1'b0, 'h123, 1'b0, 8, 64'hF83E0F83E0F83E0F));
    frames.push_back(make_frame(1'b0, ID_BASE_LEGAL_MAX, 1'b0, 8, 64'h00000000FFFFFFFF));
    for (int i = 0; i < random_count; i++) frames.push_back(random_frame(1'b1));
    foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
    wait_quiet("remote frames", frames.size());
  endtask

  // One rate phase in LISTEN_ONLY: the DUT never drives, so every edge it measures is the
  // remote's or the acknowledging node's, and each is fully corrected and seen at the pins
  task automatic rate_phase(input real offset_ppm, input bit remote_fast);
    int log_before;
    int late_max;
    int early_max;
    int phase_max;
    int expected_early;
    int expected_late;
    string label;
    label = remote_fast ? "fast" : "slow";
    u_remote.set_ppm(offset_ppm);
    wait_bits(2);
    clear_counters();
    log_before = bus_log.size();
    measuring  = 1'b1;
    send_remote_frames(RANDOM_FRAMES);
    measuring = 1'b0;
    check_delivery({label, " phase"});
    read_snapshot();
    late_max = snap16_signed(ADDR_PHASE_ERROR_LATE_MAX_LO);
    early_max = snap16_signed(ADDR_PHASE_ERROR_EARLY_MAX_LO);
    phase_max = snap16(ADDR_PHASE_ERROR_MAX_LO);
    expected_early = (correction_min < 0) ? correction_min : 0;
    expected_late = (correction_max > 0) ? correction_max : 0;
    check(early_max == expected_early, $sformatf(
          "%s: PHASE_ERROR_EARLY_MAX %0d, earliest correction at the pins %0d",
          label,
          early_max,
          expected_early
          ));
    check(late_max == expected_late, $sformatf(
          "%s: PHASE_ERROR_LATE_MAX %0d, latest correction at the pins %0d",
          label,
          late_max,
          expected_late
          ));
    check(phase_max == ((-expected_early > expected_late) ? -expected_early : expected_late),
          $sformatf(
          "%s: PHASE_ERROR_MAX %0d, largest correction at the pins %0d/%0d",
          label,
          phase_max,
          expected_early,
          expected_late
          ));
    check((snap16_signed(ADDR_PHASE_ERROR_LAST_LO) <= phase_max) && (-snap16_signed(
          ADDR_PHASE_ERROR_LAST_LO) <= phase_max), $sformatf(
          "%s: PHASE_ERROR_LAST %0d beyond PHASE_ERROR_MAX %0d",
          label,
          snap16_signed(
              ADDR_PHASE_ERROR_LAST_LO
          ),
          phase_max
          ));
    if (remote_fast) begin
      check((early_max <= EARLY_GROWN_MAX) && (early_max >= EARLY_BOUND), $sformatf(
            "fast: PHASE_ERROR_EARLY_MAX %0d outside %0d..%0d (drift %0.1f clocks)",
            early_max,
            EARLY_BOUND,
            EARLY_GROWN_MAX,
            DRIFT_CLOCKS
            ));
      check(late_max <= LATE_QUIET_BOUND, $sformatf(
            "fast: PHASE_ERROR_LATE_MAX %0d above %0d", late_max, LATE_QUIET_BOUND));
    end else begin
      check((late_max >= LATE_GROWN_MIN) && (late_max <= LATE_BOUND), $sformatf(
            "slow: PHASE_ERROR_LATE_MAX %0d outside %0d..%0d (drift %0.1f clocks)",
            late_max,
            LATE_GROWN_MIN,
            LATE_BOUND,
            DRIFT_CLOCKS
            ));
      check(early_max >= EARLY_QUIET_BOUND, $sformatf(
            "slow: PHASE_ERROR_EARLY_MAX %0d below %0d", early_max, EARLY_QUIET_BOUND));
    end
    check(snap16(ADDR_RESYNC_COUNT_LO) == resync_pins, $sformatf(
          "%s: RESYNC_COUNT %0d, o_resync strobes %0d",
          label,
          snap16(
              ADDR_RESYNC_COUNT_LO
          ),
          resync_pins
          ));
    check(resync_pins == corrections, $sformatf(
          "%s: %0d o_resync strobes, %0d corrected bits", label, resync_pins, corrections));
    check(snap16(ADDR_HARD_SYNC_COUNT_LO) == bus_log.size() - log_before, $sformatf(
          "%s: HARD_SYNC_COUNT %0d, frames on the bus %0d",
          label,
          snap16(
              ADDR_HARD_SYNC_COUNT_LO
          ),
          bus_log.size() - log_before
          ));
    check(hard_sync_pins == bus_log.size() - log_before, $sformatf(
          "%s: %0d o_hard_sync strobes for %0d frames",
          label,
          hard_sync_pins,
          bus_log.size() - log_before
          ));
    check(snap16(ADDR_RESYNC_LIMITED_COUNT_LO) == 0, $sformatf(
          "%s: RESYNC_LIMITED_COUNT %0d, every drift is within SJW",
          label,
          snap16(
              ADDR_RESYNC_LIMITED_COUNT_LO
          )
          ));
    // Listening only: no bit error, and the pin never goes dominant, so nothing is measured
    check((snap16(ADDR_BIT_ERROR_COUNT_LO) == 0) && (bit_error_pins == 0), $sformatf(
          "%s: BIT_ERROR_COUNT %0d in LISTEN_ONLY", label, snap16(ADDR_BIT_ERROR_COUNT_LO)));
    check((snap16(ADDR_LOOP_DELAY_LAST_LO) == 0) && (snap16(ADDR_LOOP_DELAY_MAX_LO) == 0),
          $sformatf(
          "%s: loop delay recorded in LISTEN_ONLY (%0d, %0d)",
          label,
          snap16(
              ADDR_LOOP_DELAY_LAST_LO
          ),
          snap16(
              ADDR_LOOP_DELAY_MAX_LO
          )
          ));
    $write("FIGURE tb_top_diagnostics %s offset_ppm=%0.0f PHASE_ERROR_EARLY_MAX=%0d clocks ",
           label, offset_ppm, early_max);
    $write("PHASE_ERROR_LATE_MAX=%0d clocks PHASE_ERROR_MAX=%0d clocks ", late_max, phase_max);
    $display("RESYNC_COUNT=%0d HARD_SYNC_COUNT=%0d frames=%0d drift_10_bits=%0.1f clocks", snap16(
             ADDR_RESYNC_COUNT_LO), snap16(ADDR_HARD_SYNC_COUNT_LO), bus_log.size() - log_before,
             DRIFT_CLOCKS);
  endtask

  // NORMAL mode, both directions: hard syncs, resyncs, bit errors and the own loop delay
  task automatic normal_phase();
    int log_before;
    int expected_loop;
    u_remote.set_ppm(0.0);
    wait_bits(2);
    clear_counters();
    log_before = bus_log.size();
    for (int i = 0; i < NORMAL_FRAMES; i++) u_remote.engine.queue_frame(random_frame(1'b1));
    wait_quiet("remote frames", NORMAL_FRAMES);
    // The DUT's frames last: their final records are its own echoes
    for (int i = 0; i < NORMAL_FRAMES; i++)
      u_harness.u_stream.engine.queue_frame(random_frame(1'b1));
    wait_quiet("dut frames", NORMAL_FRAMES);
    check_delivery("normal phase");
    read_snapshot();
    expected_loop = own_loop_clocks();
    check(snap16(ADDR_HARD_SYNC_COUNT_LO) == bus_log.size() - log_before, $sformatf(
          "normal: HARD_SYNC_COUNT %0d, frames on the bus %0d",
          snap16(
              ADDR_HARD_SYNC_COUNT_LO
          ),
          bus_log.size() - log_before
          ));
    check(
        snap16(ADDR_RESYNC_COUNT_LO) == resync_pins, $sformatf(
        "normal: RESYNC_COUNT %0d, o_resync strobes %0d", snap16(ADDR_RESYNC_COUNT_LO), resync_pins
        ));
    check(snap16(ADDR_BIT_ERROR_COUNT_LO) == bit_error_pins, $sformatf(
          "normal: BIT_ERROR_COUNT %0d, o_bit_error strobes %0d",
          snap16(
              ADDR_BIT_ERROR_COUNT_LO
          ),
          bit_error_pins
          ));
    // A transmitter reads the others' acknowledge: one bit error per own frame
    check(bit_error_pins == NORMAL_FRAMES, $sformatf(
          "normal: %0d bit errors for %0d own frames", bit_error_pins, NORMAL_FRAMES));
    check((snap16(ADDR_LOOP_DELAY_LAST_LO) == expected_loop) && (snap16(ADDR_LOOP_DELAY_MAX_LO
          ) == expected_loop), $sformatf(
          "normal: LOOP_DELAY_LAST %0d, MAX %0d, own loop gives %0d",
          snap16(
              ADDR_LOOP_DELAY_LAST_LO
          ),
          snap16(
              ADDR_LOOP_DELAY_MAX_LO
          ),
          expected_loop
          ));
    $write("FIGURE tb_top_diagnostics normal frames=%0d HARD_SYNC_COUNT=%0d RESYNC_COUNT=%0d ",
           bus_log.size() - log_before, snap16(ADDR_HARD_SYNC_COUNT_LO), snap16(
           ADDR_RESYNC_COUNT_LO));
    $display("BIT_ERROR_COUNT=%0d LOOP_DELAY_LAST=%0d clocks", snap16(ADDR_BIT_ERROR_COUNT_LO),
             snap16(ADDR_LOOP_DELAY_LAST_LO));
  endtask

  task automatic drive_rx(input logic level, input int clocks);
    @(negedge clk);
    override_level = level;
    repeat (clocks - 1) @(negedge clk);
  endtask

  // The 16-bit counters up to saturation on the shortest bit (5 clocks, sample clock 3): the
  // bench drives the receive pin, the bit-stream model and the bus are out of the loop
  task automatic saturation_phase();
    int pulses;
    int run_clocks;
    logic [63:0] data;
    u_harness.stream_hold = 1'b1;
    override_level = RECESSIVE;
    rx_override = 1'b1;
    configure(ADDR_SHADOW_PRESCALER, 5, {24'h0, 8'd1, 8'd2, 8'd1, 8'd1, 8'd1}, "short bit");
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'd1, 8'd2, 8'd1, 8'd1, 8'd1}, $sformatf(
          "short bit not active: 0x%010h", data[39:0]));
    drive_rx(RECESSIVE, 12 * SHORT_BIT_CLOCKS);
    clear_counters();
    // Hard sync enabled and a recessive sample in every bit: every dominant pulse is a hard
    // sync (the next edge falls in the sample clock, which is before the sample point)
    pulses = 0;
    run_clocks = 0;
    while ((hard_sync_pins < COUNT16_MAX + SATURATE_EXTRA) && (run_clocks < SHORT_RUN_CLOCKS_MAX))
    begin
      drive_rx(DOMINANT, 3);
      drive_rx(RECESSIVE, 5);
      pulses++;
      run_clocks += 8;
    end
    drive_rx(RECESSIVE, 4 * SHORT_BIT_CLOCKS);
    check(hard_sync_pins == pulses, $sformatf(
          "%0d o_hard_sync strobes for %0d pulses", hard_sync_pins, pulses));
    read_snapshot();
    check(snap16(ADDR_HARD_SYNC_COUNT_LO) == COUNT16_MAX, $sformatf(
          "HARD_SYNC_COUNT 0x%04h after %0d hard syncs",
          snap16(
              ADDR_HARD_SYNC_COUNT_LO
          ),
          hard_sync_pins
          ));
    // Edges one clock late in every bit with a dominant sample every few bits: hard sync stays
    // disabled and nearly every edge is a resync
    run_clocks = 0;
    while ((resync_pins < COUNT16_MAX + SATURATE_EXTRA) && (run_clocks < SHORT_RUN_CLOCKS_MAX))
    begin
      for (int period = 0; period < 6; period++) begin
        drive_rx(DOMINANT, 2);
        drive_rx(RECESSIVE, 4);
      end
      drive_rx(DOMINANT, 4);
      drive_rx(RECESSIVE, 2);
      run_clocks += 42;
    end
    drive_rx(RECESSIVE, 14 * SHORT_BIT_CLOCKS);
    read_snapshot();
    check(snap16(ADDR_RESYNC_COUNT_LO) == COUNT16_MAX, $sformatf(
          "RESYNC_COUNT 0x%04h after %0d resyncs", snap16(ADDR_RESYNC_COUNT_LO), resync_pins));
    check(snap16(ADDR_HARD_SYNC_COUNT_LO) == COUNT16_MAX, "HARD_SYNC_COUNT stays saturated");
    $write("FIGURE tb_top_diagnostics saturation HARD_SYNC_COUNT=0x%04h after %0d ", snap16(
           ADDR_HARD_SYNC_COUNT_LO), hard_sync_pins);
    $display("RESYNC_COUNT=0x%04h after %0d", snap16(ADDR_RESYNC_COUNT_LO), resync_pins);
    configure(ADDR_SHADOW_PRESCALER, 5, {
              24'h0,
              8'(DEFAULT_SJW),
              8'(DEFAULT_PHASE_SEG2),
              8'(DEFAULT_PHASE_SEG1),
              8'(DEFAULT_PROP_SEG),
              8'(DEFAULT_PRESCALER)
              }, "default timing");
    rx_override = 1'b0;
    // The bit-stream model restarts between a sample point and the next transmit point, so its
    // interface checks see whole bits
    @(posedge clk iff u_harness.sample_point);
    @(negedge clk);
    u_harness.stream_hold = 1'b0;
    wait_bits(SETTLE_BITS);
  endtask

  // Every register of 0x18..0x2F non-zero, the 8-bit counters saturated, then CLEAR_COUNTERS
  task automatic clear_phase();
    logic [127:0] no_bits;
    logic [127:0] miso_bits;
    logic [ 63:0] data;
    logic [  7:0] id_value;
    // Remote fast (early edges) with a long own loop (its first edge after SOF beyond SJW)
    u_remote.set_ppm(FAST_PPM);
    set_delays(REMOTE_LONG_PART_NS);
    wait_bits(2);
    clear_counters();
    for (int i = 0; i < 2; i++) u_remote.engine.queue_frame(random_frame(1'b1));
    wait_quiet("remote frames", 2);
    u_harness.u_stream.engine.queue_frame(random_frame(1'b1));
    wait_quiet("dut frame", 1);
    check_delivery("clear phase");
    // Dropped frames: empty and short ones
    no_bits = '0;
    for (int i = 0; i < COUNT8_EVENTS; i++) begin
      @(negedge clk);
      u_harness.u_spi.frame_bits(no_bits, (i % 2) * 3, miso_bits);
    end
    // A refused set (SJW above PHASE_SEG2), then the default SJW back
    configure(ADDR_SHADOW_SJW, 1, {56'h0, 8'(DEFAULT_PHASE_SEG2 + 1)}, "refused set");
    configure(ADDR_SHADOW_SJW, 1, {56'h0, 8'(DEFAULT_SJW)}, "default SJW");
    // Locked writes to IRQ_MASK
    u_harness.spi_write(ADDR_CONTROL, 1, {56'h0, CONTROL_LOCK_BIT});
    for (int i = 0; i < COUNT8_EVENTS; i++) u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h0);
    // CRC errors: one bit of each frame inverted, then CRC off with a good frame
    u_harness.spi_write(ADDR_CONTROL, 1, {56'h0, CONTROL_CRC_BIT});
    for (int i = 0; i < COUNT8_EVENTS; i++) begin
      @(negedge clk);
      // Never the write bit of the command: that would make a read frame
      u_harness.u_spi.write_frame_crc(ADDR_IRQ_MASK, 1, 64'h0, 1 + (i % 23), -1);
    end
    @(negedge clk);
    u_harness.u_spi.write_regs_crc(ADDR_CONTROL, 1, 64'h0);
    u_harness.read_reg(ADDR_ID, id_value);
    check(id_value == ID_VALUE, $sformatf("ID 0x%02h after SPI CRC off", id_value));
    read_snapshot();
    foreach (WIDE_REGISTERS[i]) begin
      check(snap16(WIDE_REGISTERS[i]) != 0, $sformatf(
            "register 0x%02h is 0 before CLEAR_COUNTERS", WIDE_REGISTERS[i]));
    end
    foreach (NARROW_REGISTERS[i]) begin
      check(snap8(NARROW_REGISTERS[i]) != 0, $sformatf(
            "register 0x%02h is 0 before CLEAR_COUNTERS", NARROW_REGISTERS[i]));
    end
    check(snap8(ADDR_SPI_DROP_COUNT) == COUNT8_MAX, $sformatf(
          "SPI_DROP_COUNT 0x%02h after %0d drops", snap8(ADDR_SPI_DROP_COUNT), COUNT8_EVENTS));
    check(snap8(ADDR_LOCKED_WRITE_COUNT) == COUNT8_MAX, $sformatf(
          "LOCKED_WRITE_COUNT 0x%02h after %0d locked writes",
          snap8(
              ADDR_LOCKED_WRITE_COUNT
          ),
          COUNT8_EVENTS
          ));
    check(snap8(ADDR_SPI_CRC_ERROR_COUNT) == COUNT8_MAX, $sformatf(
          "SPI_CRC_ERROR_COUNT 0x%02h after %0d CRC errors",
          snap8(
              ADDR_SPI_CRC_ERROR_COUNT
          ),
          COUNT8_EVENTS
          ));
    check(snap8(ADDR_CONFIG_REFUSED_COUNT) == 1, $sformatf(
          "CONFIG_REFUSED_COUNT %0d after one refused set", snap8(ADDR_CONFIG_REFUSED_COUNT)));
    check(snap16(ADDR_RESYNC_LIMITED_COUNT_LO) >= 1, "no limited resync with a long remote loop");
    $write("FIGURE tb_top_diagnostics before_clear SPI_DROP_COUNT=0x%02h ", snap8(
           ADDR_SPI_DROP_COUNT));
    $write("LOCKED_WRITE_COUNT=0x%02h ", snap8(ADDR_LOCKED_WRITE_COUNT));
    $write("SPI_CRC_ERROR_COUNT=0x%02h RESYNC_LIMITED_COUNT=%0d ", snap8(ADDR_SPI_CRC_ERROR_COUNT),
           snap16(ADDR_RESYNC_LIMITED_COUNT_LO));
    $display("PHASE_ERROR_EARLY_MAX=%0d PHASE_ERROR_LATE_MAX=%0d clocks", snap16_signed(
             ADDR_PHASE_ERROR_EARLY_MAX_LO), snap16_signed(ADDR_PHASE_ERROR_LATE_MAX_LO));
    // CLEAR_COUNTERS works under the lock and clears the whole range
    u_harness.spi_write(ADDR_CONTROL, 1, {56'h0, CONTROL_CLEAR});
    read_snapshot();
    for (int i = 0; i < SNAP_BYTES; i++) begin
      check(snapshot[i] == 8'h00, $sformatf(
            "register 0x%02h reads 0x%02h after CLEAR_COUNTERS",
            int'(ADDR_SNAPSHOT_FIRST) + i,
            snapshot[i]
            ));
    end
    set_delays(0.0);
  endtask

  // Reset in the middle of a remote frame: the DUT integrates again, counts from zero and
  // receives the frames that start after it
  task automatic reset_phase();
    can_frame frames[$];
    realtime reset_time;
    int waited;
    int after_reset;
    logic [7:0] control;
    u_remote.set_ppm(SLOW_PPM);
    for (int i = 0; i < 3; i++) frames.push_back(random_frame(1'b1));
    foreach (frames[i]) u_remote.engine.queue_frame(frames[i]);
    waited = 0;
    while (!(u_remote.engine.transmitting() && (u_remote.engine.tx_pos > 20)) && (waited < 400))
    begin
      wait_bits(1);
      waited++;
    end
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    reset_time = $realtime;
    u_harness.read_reg(ADDR_CONTROL, control);
    check(control == 8'h00, $sformatf("CONTROL 0x%02h after reset: LOCK not cleared", control));
    wait_quiet("frames after reset", frames.size());
    after_reset = 0;
    for (int i = 0; i < bus_log.size(); i++) begin
      if (bus_log.start_time[i] > reset_time) after_reset++;
    end
    read_snapshot();
    check(after_reset >= 1, "no frame after the reset");
    check(snap16(ADDR_HARD_SYNC_COUNT_LO) == after_reset, $sformatf(
          "HARD_SYNC_COUNT %0d after reset, %0d frames started after it",
          snap16(
              ADDR_HARD_SYNC_COUNT_LO
          ),
          after_reset
          ));
    check(snap16(ADDR_RESYNC_COUNT_LO) == resync_pins, $sformatf(
          "RESYNC_COUNT %0d after reset, o_resync strobes %0d",
          snap16(
              ADDR_RESYNC_COUNT_LO
          ),
          resync_pins
          ));
    for (int i = 0; i < after_reset; i++) begin
      int sent_slot;
      int received_slot;
      sent_slot = u_remote.engine.sent.size() - after_reset + i;
      received_slot = u_harness.u_stream.engine.received.size() - after_reset + i;
      check((received_slot >= 0) && u_harness.u_stream.engine.received[received_slot].equals(
            u_remote.engine.sent[sent_slot]), $sformatf("frame %0d after reset not received", i));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    measuring = 1'b0;
    corrections = 0;
    correction_min = 0;
    correction_max = 0;
    plain_bits = 0;
    zero_pins = 1'b0;
    u_harness.stream_hold = 1'b0;
    rx_override = 1'b0;
    override_level = RECESSIVE;
    remote_sent_index = 0;
    dut_received_index = 0;
    dut_sent_index = 0;
    remote_received_index = 0;
    rst_n = 1'b0;
    bus_log = new();
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_remote.engine.log = bus_log;
    u_acker.engine.log = bus_log;
    set_delays(0.0);
    u_harness.guard_dut_rxd();
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    wait_bits(SETTLE_BITS);
    // After reset every statistic reads 0
    read_snapshot();
    for (int i = 0; i < SNAP_BYTES; i++) begin
      check(snapshot[i] == 8'h00, $sformatf(
            "register 0x%02h reads 0x%02h after reset", int'(ADDR_SNAPSHOT_FIRST) + i, snapshot[i]
            ));
    end
    set_mode(MODE_LISTEN_ONLY);
    rate_phase(FAST_PPM, 1'b1);
    rate_phase(SLOW_PPM, 1'b0);
    set_mode(MODE_NORMAL);
    normal_phase();
    saturation_phase();
    clear_phase();
    reset_phase();
    cases += u_harness.u_stream.checks + corrections + plain_bits;
    errors += u_harness.u_stream.errors + u_harness.u_stream.engine.error_count + u_remote.engine.error_count
        + u_acker.engine.error_count;
    $display("RESULT tb_top_diagnostics cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_diagnostics failed");
  end

  // Assertions

  a_listen_only_recessive :
  assert property (@(posedge clk) disable iff (!rst_n) (u_harness.mode == MODE_LISTEN_ONLY) |-> u_harness.can_tx)
  else $error("o_can_tx dominant in LISTEN_ONLY");

  a_syncs_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
