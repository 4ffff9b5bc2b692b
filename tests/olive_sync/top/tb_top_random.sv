// Random regression of olive_sync_top on the seed, every clock and every SPI read checked against
// the pin-only reference model: legal and illegal timing sets over the whole prescaler range,
// operating modes, triple sampling, configuration lock, CRC-protected SPI frames, remote traffic
// within +/-1 %, error and overload flags of two remote CAN nodes, noise, the node sending through
// a loop delay, stuck levels, bad frames, resets.
`timescale 1ns / 1ps
module tb_top_random;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  // Non-default parameters, so that the reset values come from the parameters
  localparam int RESET_PRESCALER = 4;
  localparam int RESET_PROP_SEG = 5;
  localparam int RESET_PHASE_SEG1 = 4;
  localparam int RESET_PHASE_SEG2 = 4;
  localparam int RESET_SJW = 2;
  localparam int DOM_TIMEOUT = 1200;
  localparam int SPI_MAX = 6;
  localparam int CLK_NS = 25;
  localparam real LOOP_EDGE_OFFSET_NS = 0.5;
  localparam longint RUN_CYCLES = 2_000_000;
  // An episode on the longest bit may run on after the end of the run
  localparam longint WATCHDOG_CYCLES = RUN_CYCLES + 1_000_000;
  // Bits of one frame or idle stretch are cut down so that an episode stays near this many clocks
  localparam int EPISODE_BUDGET_CLOCKS = 60_000;
  localparam int MIN_EPISODE_BITS = 4;
  localparam int MAX_OFFSET_PPM = 10000;
  localparam int RESET_MIN_GAP_CLOCKS = 150_000;
  localparam int RESET_MAX_GAP_CLOCKS = 450_000;
  // Error traffic: two remote CAN nodes at the timing in use, on bits of at most this many clocks
  localparam int REMOTE_NODES = 2;
  localparam int SENDER_NODE = 0;
  localparam int WITNESS_NODE = 1;
  localparam int ERROR_MAX_BIT_CLOCKS = 400;
  localparam int ERROR_EPISODE_MAX_BITS = 600;
  localparam int ERROR_NODES_IDLE_MAX_BITS = 40;
  localparam int ERROR_FRAME_DLC_MAX = 2;
  localparam int EOF_FLAG_BITS_MAX = EOF_BITS - 2;
  localparam int ERROR_TAIL_BITS_MAX = 14;
  localparam int NODE_LOOP_MIN_NS = 20;
  localparam int NODE_LOOP_MAX_NS = 900;
  // Initial value of the SPI frames' CRC-8 in the specification
  localparam logic [7:0] HOST_CRC_INIT = 8'hFF;

  // Where the flags of an error-traffic episode come
  typedef enum int {
    ERR_WITNESS_FLAG_IN_FRAME,
    ERR_SENDER_FLAG_IN_FRAME,
    ERR_FLAG_IN_NODE_FRAME,
    ERR_FLAG_IN_EOF,
    ERR_OVERLOAD,
    ERR_ERROR_THEN_OVERLOAD,
    ERR_FLAG_NEAR_CRC_END,
    ERR_KINDS
  } error_kind_e;

  // ---------------------------------------------------------------------------------------------
  // Bench pins and the shared harness
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic remote_line;
  logic noise_flip;
  logic can_rx;
  logic tx_bit;
  logic tx_enable;
  int loop_delay_ns;
  // The DUT transceiver's RXD: the bus junction, where the DUT's own TXD arrives after its loop
  // delay and the remote nodes' TXD without delay
  logic xcvr_rxd;
  // Remote CAN nodes: on the bus only while connected, for an error-traffic episode
  logic [REMOTE_NODES-1:0] node_txd;
  logic [REMOTE_NODES-1:0] node_bus_txd;
  logic [REMOTE_NODES-1:0] node_bus_rxd;
  logic [REMOTE_NODES-1:0] nodes_rxd;
  logic nodes_connected;

  assign node_bus_txd = nodes_connected ? node_txd : '1;
  assign nodes_rxd = nodes_connected ? ({REMOTE_NODES{remote_line}} & node_bus_rxd) : '1;
  assign can_rx = (remote_line & xcvr_rxd) ^ noise_flip;

  // Clock, DUT with the bench's parameters, SPI master, the bus with the DUT's transceiver and
  // one per remote node; the bench drives the bit interface itself
  olive_sync_tb_harness #(
      .NAME            ("tb_top_random"),
      .WATCHDOG_CLOCKS (WATCHDOG_CYCLES),
      .REMOTES         (REMOTE_NODES),
      .STREAM          (1'b0),
      .PRESCALER       (RESET_PRESCALER),
      .PROP_SEG        (RESET_PROP_SEG),
      .PHASE_SEG1      (RESET_PHASE_SEG1),
      .PHASE_SEG2      (RESET_PHASE_SEG2),
      .SJW             (RESET_SJW),
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT),
      .SPI_MAX_BYTES   (SPI_MAX)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (tx_bit),
      .i_tx_enable (tx_enable),
      .o_xcvr_rxd  (xcvr_rxd),
      .i_remote_txd(node_bus_txd),
      .o_remote_rxd(node_bus_rxd),
      .o_bus_line  ()
  );

  olive_sync_tb_ref_model #(
      .PRESCALER       (RESET_PRESCALER),
      .PROP_SEG        (RESET_PROP_SEG),
      .PHASE_SEG1      (RESET_PHASE_SEG1),
      .PHASE_SEG2      (RESET_PHASE_SEG2),
      .SJW             (RESET_SJW),
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT),
      .SPI_MAX_BYTES   (SPI_MAX)
  ) u_model (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_can_rx          (can_rx),
      .i_spi_sclk        (u_harness.spi_sclk),
      .i_spi_cs_n        (u_harness.spi_cs_n),
      .i_spi_mosi        (u_harness.spi_mosi),
      .i_tx_bit          (tx_bit),
      .i_tx_enable       (tx_enable),
      .i_dut_can_tx      (u_harness.can_tx),
      .i_dut_spi_miso    (u_harness.spi_miso),
      .i_dut_spi_miso_oe (u_harness.spi_miso_oe),
      .i_dut_tx_point    (u_harness.tx_point),
      .i_dut_sample_point(u_harness.sample_point),
      .i_dut_sampled_bit (u_harness.sampled_bit),
      .i_dut_bit_error   (u_harness.bit_error),
      .i_dut_hard_sync   (u_harness.hard_sync),
      .i_dut_resync      (u_harness.resync),
      .i_dut_bus_idle    (u_harness.bus_idle),
      .i_dut_hs_enabled  (u_harness.hs_enabled),
      .i_dut_irq         (u_harness.irq),
      .i_dut_mode        (u_harness.mode)
  );

  olive_sync_tb_bit_driver u_remote (.o_line(remote_line));

  olive_sync_tb_noise u_noise (.o_flip(noise_flip));

  olive_sync_tb_remote_node #(
      .NAME("sender")
  ) u_sender (
      .i_rxd(nodes_rxd[SENDER_NODE]),
      .o_txd(node_txd[SENDER_NODE])
  );

  olive_sync_tb_remote_node #(
      .NAME("witness")
  ) u_witness (
      .i_rxd(nodes_rxd[WITNESS_NODE]),
      .o_txd(node_txd[WITNESS_NODE])
  );

  // ---------------------------------------------------------------------------------------------
  // Cycle count and the node's bit source
  // ---------------------------------------------------------------------------------------------
  longint cycle;
  bit node_bits[$];
  bit node_idle_bit;
  bit node_idle_enable;
  bit node_abort_on_error;
  bit running;

  initial cycle = 0;
  always @(posedge clk) cycle++;

  // The bit-stream layer presents its next bit in the clock after the sample point
  always @(negedge clk) begin
    watch_delimiters();
    if (u_harness.sample_point) begin
      // in error traffic the layer ends its frame at a bit error, as a CAN controller does
      if (u_harness.bit_error && node_abort_on_error) node_bits.delete();
      if (node_bits.size() > 0) begin
        tx_bit = node_bits.pop_front();
        tx_enable = 1'b1;
      end else begin
        tx_bit = node_idle_bit;
        tx_enable = node_idle_enable;
      end
    end
  end

  // The node's own loop: its TXD through the DUT's transceiver to the bus and straight back; the
  // half nanosecond keeps the echo's edges off the clock edges
  task automatic set_loop_delay(input int delay_ns);
    loop_delay_ns = delay_ns;
    u_harness.set_dut_delays(real'(delay_ns) + LOOP_EDGE_OFFSET_NS, 0.0);
  endtask

  // Bit length in clocks of the timing in use, as the reference model holds it
  function automatic int active_bit_clocks();
    return u_model.bit_last_r + 1;
  endfunction

  function automatic op_mode_e active_mode_now();
    return u_model.active_mode();
  endfunction

  function automatic int active_prescaler();
    return u_model.prescaler_r;
  endfunction

  // Fewer bits at long bit times, so that the run time stays bounded at a prescaler of 255
  function automatic int scaled_bits(input int wanted);
    int affordable;
    affordable = EPISODE_BUDGET_CLOCKS / active_bit_clocks();
    if (affordable < MIN_EPISODE_BITS) affordable = MIN_EPISODE_BITS;
    return (wanted < affordable) ? wanted : affordable;
  endfunction

  // Uniform in low..high; $urandom_range itself takes unsigned bounds
  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(32'(high - low), 0));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Episode counters
  // ---------------------------------------------------------------------------------------------
  int unsigned episodes_remote;
  int unsigned episodes_node;
  int unsigned episodes_collision;
  int unsigned episodes_stuck_bus;
  int unsigned episodes_stuck_node;
  int unsigned episodes_idle;
  int unsigned episodes_error;
  int unsigned episodes_error_deferred;
  int unsigned error_kind_count[ERR_KINDS];
  int unsigned error_frames;
  int unsigned overload_frames;
  int unsigned detected_error_flags;
  int unsigned error_traffic_mismatches;
  int unsigned error_hs_rises;
  int unsigned error_idle_rises;
  int unsigned error_commits;
  int unsigned error_node_bit_errors;
  int unsigned error_episodes_on_bus;
  int unsigned hs_after_delimiter;
  longint error_episode_clocks;
  int unsigned idle_after_delimiter;
  int unsigned spi_ops;
  int unsigned spi_bad;
  int unsigned spi_timing_writes;
  int unsigned resets_applied;
  int unsigned spi_mode_writes;
  int unsigned spi_crc_frames;
  int unsigned spi_crc_bad;
  int unsigned spi_crc_toggles;
  int unsigned spi_crc_crafted;
  int unsigned spi_crc_without_len;
  int unsigned spi_lock_attempts;
  int unsigned spi_clears;
  int unsigned spi_new_reads;
  int unsigned spi_long_quantum;

  // ---------------------------------------------------------------------------------------------
  // Bus traffic: remote frames, node frames, collisions, stuck dominant levels
  // ---------------------------------------------------------------------------------------------
  task automatic remote_setup();
    u_remote.set_bit_time_ns(real'(active_bit_clocks() * CLK_NS));
    u_remote.set_offset_ppm(real'(random_range(-MAX_OFFSET_PPM, MAX_OFFSET_PPM)));
    u_remote.set_jitter_ns(real'(random_range(0, 4)));
  endtask

  task automatic noise_setup();
    int quantum_ns;
    quantum_ns = active_prescaler() * CLK_NS;
    case (random_range(
        0, 5
    ))
      0, 1, 2: u_noise.stop_random();
      3, 4: begin
        // glitches shorter than one quantum
        if (quantum_ns > 10) u_noise.start_random(1500, 20000, 2, quantum_ns - 5);
        else u_noise.stop_random();
      end
      default: u_noise.start_random(3000, 40000, 2, 3 * quantum_ns + 20);
    endcase
  endtask

  task automatic wait_node_done();
    int waited;
    waited = 0;
    while ((node_bits.size() > 0) && (waited < 400000)) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Error and overload traffic: the two remote nodes join the bus at the timing in use, send short
  // frames and raise a requested error or overload flag; the other node answers with its own,
  // which superposes, and both end with the delimiter and intermission
  // ---------------------------------------------------------------------------------------------
  function automatic can_frame short_frame();
    bit extended;
    int id;
    extended = (random_range(0, 3) == 0);
    if (extended) id = int'($urandom_range(32'h1FFFFFFF, 0) & 32'h1FBFFFFF);
    else id = random_range(0, ID_BASE_LEGAL_MAX);
    return make_frame(
        extended, id, 1'b0, random_range(0, ERROR_FRAME_DLC_MAX), {$urandom, $urandom}
    );
  endfunction

  function automatic bit nodes_quiet();
    return u_sender.engine.quiet() && u_witness.engine.quiet();
  endfunction

  function automatic bit nodes_idle();
    return (u_sender.engine.state == ST_IDLE) && (u_witness.engine.state == ST_IDLE);
  endfunction

  task automatic wait_bits(input int bits);
    repeat (bits * active_bit_clocks()) @(negedge clk);
  endtask

  task automatic error_traffic_episode();
    error_kind_e kind;
    can_frame frame;
    bit unstuffed[$];
    bit stuffed[$];
    bit is_stuff[$];
    int source_index[$];
    int length;
    int flag_after;
    int waited;
    int offset_ppm;
    int loop_max_ns;
    int unsigned errors_before;
    int unsigned error_flags_before;
    int unsigned overload_flags_before;
    int unsigned detected_before;
    int unsigned hs_rises_before;
    int unsigned idle_rises_before;
    int unsigned commits_before;
    int unsigned bit_errors_before;
    longint start_cycle;
    // A CAN frame on the longest bits would take most of the run: a quiet stretch instead
    if (active_bit_clocks() > ERROR_MAX_BIT_CLOCKS) begin
      episodes_error_deferred++;
      wait_bits(scaled_bits(8));
      return;
    end
    episodes_error++;
    start_cycle = cycle;
    if (active_mode_now() != MODE_LOOPBACK_INTERNAL) error_episodes_on_bus++;
    kind = error_kind_e'(random_range(0, int'(ERR_KINDS) - 1));
    error_kind_count[kind]++;
    errors_before = u_model.errors;
    error_flags_before = u_sender.engine.error_flags_raised + u_witness.engine.error_flags_raised;
    overload_flags_before = u_sender.engine.overload_flags_raised +
        u_witness.engine.overload_flags_raised;
    detected_before = u_sender.engine.error_count + u_witness.engine.error_count;
    hs_rises_before = u_model.model_hs_rises;
    idle_rises_before = u_model.model_idle_rises;
    commits_before = u_model.model_commits;
    bit_errors_before = u_model.model_bit_errors;
    // Both nodes at the timing in use, on one oscillator offset within +/-1 %
    offset_ppm = random_range(-MAX_OFFSET_PPM, MAX_OFFSET_PPM);
    u_sender.set_timing(int'(u_model.active_r.prescaler), int'(u_model.active_r.prop_seg),
                        int'(u_model.active_r.phase_seg1), int'(u_model.active_r.phase_seg2),
                        int'(u_model.active_r.sjw));
    u_witness.set_timing(int'(u_model.active_r.prescaler), int'(u_model.active_r.prop_seg),
                         int'(u_model.active_r.phase_seg1), int'(u_model.active_r.phase_seg2),
                         int'(u_model.active_r.sjw));
    u_sender.set_ppm(real'(offset_ppm));
    u_witness.set_ppm(real'(offset_ppm));
    u_sender.resume_node();
    u_witness.resume_node();
    nodes_connected = 1'b1;
    frame = short_frame();
    frame.unstuffed_bits(unstuffed);
    stuff_bits(unstuffed, stuffed, is_stuff, source_index);
    length = stuffed.size();
    // The six flag bits stay inside the stuffed bits of the frame
    flag_after = random_range(1, length - ERROR_FLAG_BITS - 1);
    case (kind)
      ERR_WITNESS_FLAG_IN_FRAME: begin
        u_witness.request_flag(ST_FRAME, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
      end
      ERR_SENDER_FLAG_IN_FRAME: begin
        u_sender.request_flag(ST_FRAME, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
      end
      ERR_FLAG_IN_NODE_FRAME: begin
        // The node sends the frame through its loop delay, within half of PROP_SEG
        u_witness.request_flag(ST_FRAME, flag_after, 1'b0);
        waited = 0;
        while (!nodes_idle() && (waited < ERROR_NODES_IDLE_MAX_BITS)) begin
          wait_bits(1);
          waited++;
        end
        loop_max_ns = int'(u_model.active_r.prop_seg) * active_prescaler() * CLK_NS / 2;
        if (loop_max_ns > NODE_LOOP_MAX_NS) loop_max_ns = NODE_LOOP_MAX_NS;
        if (loop_max_ns < NODE_LOOP_MIN_NS) loop_max_ns = NODE_LOOP_MIN_NS;
        set_loop_delay(random_range(NODE_LOOP_MIN_NS, loop_max_ns));
        node_abort_on_error = 1'b1;
        foreach (stuffed[index]) node_bits.push_back(stuffed[index]);
        // CRC delimiter; the acknowledge and the end of frame are the remote nodes' to give
        node_bits.push_back(RECESSIVE);
      end
      ERR_FLAG_IN_EOF: begin
        u_witness.request_flag(ST_EOF, random_range(0, EOF_FLAG_BITS_MAX), 1'b0);
        u_sender.engine.queue_frame(frame);
      end
      ERR_OVERLOAD: begin
        u_witness.request_flag(ST_INTERMISSION, random_range(0, 1), 1'b1);
        u_sender.engine.queue_frame(frame);
      end
      ERR_ERROR_THEN_OVERLOAD: begin
        u_sender.request_flag(ST_FRAME, flag_after, 1'b0);
        u_witness.request_flag(ST_INTERMISSION, random_range(0, 1), 1'b1);
        u_sender.engine.queue_frame(frame);
      end
      default: begin
        // Near the end of the CRC field, where the flags meet the CRC delimiter; a second frame
        // follows the retransmission
        u_witness.request_flag(ST_FRAME, random_range(length - ERROR_FLAG_BITS, length - 2), 1'b0);
        u_sender.engine.queue_frame(frame);
        u_sender.engine.queue_frame(short_frame());
      end
    endcase
    // Until every frame is through and both nodes are idle again, retransmissions included
    waited = 0;
    while (!(nodes_quiet() && (node_bits.size() == 0)) && (waited < ERROR_EPISODE_MAX_BITS)) begin
      wait_bits(1);
      waited++;
    end
    wait_bits(random_range(0, ERROR_TAIL_BITS_MAX));
    u_sender.pause_node();
    u_witness.pause_node();
    nodes_connected = 1'b0;
    node_abort_on_error = 1'b0;
    error_frames += u_sender.engine.error_flags_raised + u_witness.engine.error_flags_raised -
        error_flags_before;
    overload_frames += u_sender.engine.overload_flags_raised +
        u_witness.engine.overload_flags_raised - overload_flags_before;
    detected_error_flags += u_sender.engine.error_count + u_witness.engine.error_count -
        detected_before;
    error_traffic_mismatches += u_model.errors - errors_before;
    error_hs_rises += u_model.model_hs_rises - hs_rises_before;
    error_idle_rises += u_model.model_idle_rises - idle_rises_before;
    error_commits += u_model.model_commits - commits_before;
    error_episode_clocks += cycle - start_cycle;
    if (kind == ERR_FLAG_IN_NODE_FRAME) begin
      error_node_bit_errors += u_model.model_bit_errors - bit_errors_before;
    end
  endtask

  // Hard-sync enable and bus idle at the pins after an error or overload delimiter of the remote
  // nodes (the model predicts both in every clock; this counts that the traffic reached them)
  bit   delimiter_before_hs;
  bit   delimiter_before_idle;
  logic hs_enabled_prev;
  logic bus_idle_prev;
  function automatic void watch_delimiters();
    if (nodes_connected && ((u_sender.engine.state == ST_ERROR_DELIM) ||
                            (u_witness.engine.state == ST_ERROR_DELIM))) begin
      delimiter_before_hs   = 1'b1;
      delimiter_before_idle = 1'b1;
    end
    if (!rst_n) begin
      delimiter_before_hs   = 1'b0;
      delimiter_before_idle = 1'b0;
    end
    if ((u_harness.hs_enabled === 1'b1) && (hs_enabled_prev === 1'b0) && delimiter_before_hs) begin
      hs_after_delimiter++;
      delimiter_before_hs = 1'b0;
    end
    if ((u_harness.bus_idle === 1'b1) && (bus_idle_prev === 1'b0) && delimiter_before_idle) begin
      idle_after_delimiter++;
      delimiter_before_idle = 1'b0;
    end
    hs_enabled_prev = u_harness.hs_enabled;
    bus_idle_prev   = u_harness.bus_idle;
  endfunction

  task automatic traffic_process();
    bit frame[$];
    int kind;
    while (running) begin
      kind = random_range(0, 16);
      remote_setup();
      noise_setup();
      @(negedge clk);
      if (kind <= 6) begin
        episodes_remote++;
        frame.delete();
        u_remote.append_frame(frame, scaled_bits(random_range(8, 90)), random_range(0, 4));
        u_remote.drive_bits(frame, real'(random_range(1, 3000)));
      end else if (kind <= 9) begin
        episodes_node++;
        if (node_bits.size() == 0) begin
          set_loop_delay(random_range(20, 900));
          frame.delete();
          u_remote.append_frame(frame, scaled_bits(random_range(8, 70)), 0);
          // no acknowledge from anyone: the node sends its delimiters recessive
          frame[frame.size()-1] = RECESSIVE;
          node_bits = frame;
        end
        wait_node_done();
        repeat (scaled_bits(3) * active_bit_clocks()) @(negedge clk);
      end else if (kind <= 11) begin
        // both start a frame near the same time: arbitration-like collisions and bit errors
        episodes_collision++;
        frame.delete();
        u_remote.append_frame(frame, scaled_bits(random_range(8, 60)), 0);
        node_bits = frame;
        frame.delete();
        u_remote.append_frame(frame, scaled_bits(random_range(8, 60)), random_range(0, 3));
        u_remote.drive_bits(frame, real'(random_range(1, 2 * active_bit_clocks() * CLK_NS)));
        wait_node_done();
      end else if (kind == 12) begin
        episodes_stuck_bus++;
        u_remote.drive_level(DOMINANT, (DOM_TIMEOUT + random_range(-40, 600)) * CLK_NS);
        u_remote.drive_level(RECESSIVE, random_range(1, 3) * active_bit_clocks() * CLK_NS);
      end else if (kind == 13) begin
        episodes_stuck_node++;
        set_loop_delay(random_range(20, 900));
        node_idle_bit = DOMINANT;
        node_idle_enable = 1'b1;
        repeat (DOM_TIMEOUT + scaled_bits(random_range(0, 8)) * active_bit_clocks()) @(negedge clk);
        frame.delete();
        u_remote.append_level(frame, RECESSIVE, random_range(1, 2));
        u_remote.append_level(frame, DOMINANT, random_range(0, 3));
        node_bits = frame;
        node_idle_bit = RECESSIVE;
        node_idle_enable = 1'b0;
        wait_node_done();
      end else if (kind == 16) begin
        error_traffic_episode();
      end else begin
        episodes_idle++;
        u_noise.stop_random();
        repeat (scaled_bits(random_range(5, 20)) * active_bit_clocks()) @(negedge clk);
      end
      // intermission and bus idle, so that pending timing sets commit now and then
      u_remote.drive_level(RECESSIVE, random_range(0, 14) * active_bit_clocks() * CLK_NS);
    end
    u_noise.stop_random();
  endtask

  // ---------------------------------------------------------------------------------------------
  // SPI traffic: reads, writes of every register class, timing sets, bad frames
  // ---------------------------------------------------------------------------------------------
  function automatic logic [39:0] random_timing(input bit legal);
    int prescaler, prop, ps1, ps2, sjw;
    int shape;
    shape = random_range(0, 15);
    if (shape <= 3) begin
      // long quanta with short segments
      prescaler = random_range(9, 40);
      prop = random_range(1, 3);
      ps1 = random_range(1, 2);
      ps2 = random_range(2, 3);
    end else if (shape <= 6) begin
      // the whole prescaler range with the whole segment ranges
      prescaler = random_range(1, 255);
      prop = random_range(1, 32);
      ps1 = random_range(1, 16);
      ps2 = random_range(2, 16);
    end else if (shape <= 8) begin
      // the largest prescalers with short bits, and the edges of the range
      prescaler = (random_range(0, 1) == 0) ?
          random_range(200, 255) : ((random_range(0, 1) == 0) ? 1 : 255);
      prop = random_range(1, 4);
      ps1 = random_range(1, 3);
      ps2 = random_range(2, 4);
    end else begin
      prescaler = random_range(1, 8);
      prop = random_range(1, 12);
      ps1 = random_range(1, 8);
      ps2 = random_range(2, 8);
    end
    sjw = random_range(1, (ps2 < 4) ? ps2 : 4);
    if ((shape == 5) || (shape == 6)) sjw = random_range(1, ps2);
    if (!legal) begin
      case (random_range(
          0, 7
      ))
        0: sjw = ps2 + random_range(1, 3);
        1: prescaler = 0;
        2: prop = (random_range(0, 1) == 0) ? 0 : random_range(33, 255);
        3: ps1 = (random_range(0, 1) == 0) ? 0 : random_range(17, 255);
        4: begin
          ps2 = random_range(0, 1);
          sjw = 1;
        end
        5: ps2 = random_range(17, 255);
        6: sjw = random_range(17, 255);
        default: sjw = 0;
      endcase
    end
    return {8'(sjw), 8'(ps2), 8'(ps1), 8'(prop), 8'(prescaler)};
  endfunction

  // Host operations in the frame format in force (CONTROL.SPI_CRC_EN as the model holds it);
  // CRC-protected frames from the SPI master model and its CRC-8, bad ones built here with it
  function automatic logic [7:0] crc_over(input logic [7:0] frame_bytes[$]);
    logic [7:0] crc;
    crc = HOST_CRC_INIT;
    foreach (frame_bytes[index]) crc = u_harness.u_spi.crc8_byte(crc, frame_bytes[index]);
    return crc;
  endfunction

  task automatic send_bytes(input logic [7:0] frame_bytes[$], input int num_bits);
    logic [127:0] bits;
    logic [127:0] miso_bits;
    bits = '0;
    foreach (frame_bytes[index]) begin
      if (index < 16) bits[127-8*index-:8] = frame_bytes[index];
    end
    if (num_bits > 128) num_bits = 128;
    u_harness.u_spi.frame_bits(bits, num_bits, miso_bits);
  endtask

  // CRC write frame CMD, LEN, data, CRC; flip_bit >= 0 inverts one frame bit, sent_bytes >= 0
  // cuts the frame short
  task automatic crc_write(input logic [6:0] addr, input int count, input logic [63:0] data,
                           input int flip_bit, input int sent_bytes);
    spi_crc_frames++;
    u_harness.u_spi.write_frame_crc(addr, count, data, flip_bit, sent_bytes);
  endtask

  // A write frame with a residue of 0 that must not be applied: CMD, the given LEN, data_bytes
  // data bytes, then the CRC of all of them
  task automatic crc_write_crafted(input logic [6:0] addr, input logic [7:0] len_field,
                                   input int data_bytes, input logic [63:0] data);
    logic [7:0] frame_bytes[$];
    frame_bytes.push_back({1'b1, addr});
    frame_bytes.push_back(len_field);
    for (int index = 0; index < data_bytes; index++) frame_bytes.push_back(data[8*index+:8]);
    frame_bytes.push_back(crc_over(frame_bytes));
    spi_crc_frames++;
    spi_crc_crafted++;
    send_bytes(frame_bytes, 8 * frame_bytes.size());
  endtask

  // A write frame of the format without LEN, CMD, data, CRC over CMD and data: in the format with
  // LEN its first data byte is taken as LEN
  task automatic crc_write_without_len(input logic [6:0] addr, input int count,
                                       input logic [63:0] data);
    logic [7:0] frame_bytes[$];
    frame_bytes.push_back({1'b1, addr});
    for (int index = 0; index < count; index++) frame_bytes.push_back(data[8*index+:8]);
    frame_bytes.push_back(crc_over(frame_bytes));
    spi_crc_frames++;
    send_bytes(frame_bytes, 8 * frame_bytes.size());
  endtask

  // CRC read frame: CMD, LEN, then don't-care bytes; the model checks data and CRC at MISO
  task automatic crc_read(input logic [6:0] addr, input logic [7:0] len_field,
                          input int bytes_after_cmd);
    logic [7:0] frame_bytes[$];
    frame_bytes.push_back({1'b0, addr});
    frame_bytes.push_back(len_field);
    for (int index = 1; index < bytes_after_cmd; index++) frame_bytes.push_back(8'($urandom));
    spi_crc_frames++;
    send_bytes(frame_bytes, 8 * (bytes_after_cmd + 1));
  endtask

  task automatic host_write(input logic [6:0] addr, input int count, input logic [63:0] data);
    if (u_model.crc_en_r) crc_write(addr, count, data, -1, -1);
    else u_harness.u_spi.write_regs(addr, count, data);
  endtask

  task automatic host_read(input logic [6:0] addr, input int count);
    logic [63:0] data;
    if (u_model.crc_en_r) crc_read(addr, 8'(count), count + 1);
    else u_harness.u_spi.read_regs(addr, count, data);
  endtask

  // CONTROL value that keeps the frame format and the lock as they are unless asked
  function automatic logic [7:0] control_byte(input bit clear, input bit lock, input bit crc_en);
    logic [7:0] value;
    value = '0;
    value[CONTROL_CLEAR_COUNTERS] = clear;
    value[CONTROL_LOCK] = lock;
    value[CONTROL_SPI_CRC_EN] = crc_en;
    return value;
  endfunction

  function automatic logic [7:0] random_mode_code();
    case (random_range(
        0, 9
    ))
      0, 1, 2: return 8'(MODE_NORMAL);
      3, 4: return 8'(MODE_LISTEN_ONLY);
      5, 6: return 8'(MODE_LOOPBACK_INTERNAL);
      7, 8: return 8'(MODE_LOOPBACK_EXTERNAL);
      default: return 8'(random_range(MODE_MAX + 1, 255));
    endcase
  endfunction

  function automatic logic [7:0] random_sam_code();
    case (random_range(
        0, 9
    ))
      0, 1, 2, 3: return 8'h00;
      4, 5, 6, 7, 8: return 8'h01;
      default: return 8'(random_range(SAM_MAX + 1, 255));
    endcase
  endfunction

  task automatic spi_process();
    logic [63:0] data;
    logic [127:0] bits;
    logic [127:0] miso_bits;
    int kind;
    int count;
    int num_bits;
    int first;
    int waited;
    int next_long_quantum_op;
    next_long_quantum_op = random_range(50, 300);
    while (running) begin
      repeat (random_range(20, 4000)) @(negedge clk);
      // Until one quantum above 64 clocks has been in use: a legal long-quantum set, then only
      // this wait until it commits, since later shadow writes would replace it
      if ((u_model.long_quantum_commits == 0) && (spi_ops >= next_long_quantum_op) &&
          !u_model.lock_r) begin
        spi_ops++;
        spi_long_quantum++;
        host_write(ADDR_SHADOW_MODE, 2, {48'h0, 8'(random_range(0, 1)), 8'(random_range(0, 3))});
        host_write(ADDR_SHADOW_PRESCALER, 5, {
                   24'h0,
                   8'(random_range(1, 2)),
                   8'(random_range(2, 3)),
                   8'(random_range(1, 3)),
                   8'(random_range(1, 4)),
                   8'(random_range(65, 255))
                   });
        waited = 0;
        while (running && u_model.pending_r && (waited < 200_000)) begin
          @(negedge clk);
          waited++;
        end
        next_long_quantum_op = spi_ops + 40;
        continue;
      end
      if (random_range(0, 7) == 0) begin
        u_harness.u_spi.set_half_period_ns(random_range(100, 160));
        u_harness.u_spi.set_gap_ns(random_range(100, 400));
        u_harness.u_spi.set_jitter_ns(random_range(0, 40));
      end
      @(negedge clk);
      spi_ops++;
      kind = random_range(0, 37);
      case (kind)
        0, 1, 2, 3, 4, 5: begin
          host_read(7'(random_range(0, 127)), random_range(1, SPI_MAX));
        end
        6, 7: host_read(7'(random_range(0, int'(ADDR_SNAPSHOT_LAST))), random_range(1, SPI_MAX));
        8: begin
          spi_timing_writes++;
          // mostly with the commit flags cleared and masked first, so that o_irq shows the
          // commit clock
          if (random_range(0, 3) != 0) begin
            host_write(ADDR_FLAGS, 2, {48'h0, 8'h18 | 8'($urandom), 8'h18});
          end
          host_write(ADDR_SHADOW_PRESCALER, 5, {24'h0, random_timing(1'b1)});
        end
        9: begin
          spi_timing_writes++;
          host_write(ADDR_SHADOW_PRESCALER, 5, {24'h0, random_timing(1'b0)});
        end
        10: begin
          // one shadow field at a time
          spi_timing_writes++;
          data  = {24'h0, random_timing(random_range(0, 3) != 0)};
          count = random_range(0, 4);
          host_write(ADDR_SHADOW_PRESCALER + 7'(count), 1, data >> (8 * count));
        end
        11: host_write(ADDR_IRQ_MASK, 1, 64'($urandom));
        12: host_write(ADDR_FLAGS, 1, 64'($urandom));
        13: begin
          spi_clears++;
          host_write(ADDR_CONTROL, 1, 64'(control_byte(random_range(0, 1), 1'b0, u_model.crc_en_r
                     )));
        end
        14: begin
          // a burst across several register classes, maybe wrapping the address; the CONTROL
          // byte keeps the lock clear and mostly the frame format
          count = random_range(1, SPI_MAX);
          first = random_range(0, 127);
          data  = {$urandom, $urandom};
          for (int index = 0; index < count; index++) begin
            if (7'(first + index) == ADDR_CONTROL) begin
              data[8*index+CONTROL_LOCK] = 1'b0;
              if (random_range(0, 3) != 0) data[8*index+CONTROL_SPI_CRC_EN] = u_model.crc_en_r;
            end
          end
          host_write(7'(first), count, data);
        end
        15, 16, 17: begin
          spi_bad++;
          bits = {$urandom, $urandom, $urandom, $urandom};
          case (random_range(
              0, 4
          ))
            0: num_bits = 0;
            1: num_bits = random_range(1, 7);
            2: num_bits = 8;
            3: num_bits = 8 * random_range(1, SPI_MAX + 1) + random_range(1, 7);
            default: num_bits = 8 * (SPI_MAX + random_range(2, 8));
          endcase
          if (num_bits > 128) num_bits = 128;
          u_harness.u_spi.frame_bits(bits, num_bits, miso_bits);
        end
        18, 19: host_read(ADDR_STATUS, random_range(1, 3));
        20, 21, 22: begin
          // operating mode and triple sampling, illegal codes included
          spi_mode_writes++;
          host_write(ADDR_SHADOW_MODE, 2, {48'h0, random_sam_code(), random_mode_code()});
        end
        23: begin
          spi_mode_writes++;
          if (random_range(0, 1) == 0) host_write(ADDR_SHADOW_MODE, 1, 64'(random_mode_code()));
          else host_write(ADDR_SHADOW_SAM, 1, 64'(random_sam_code()));
        end
        24: begin
          // timing without the prescaler, mode and SAM in one frame
          spi_mode_writes++;
          spi_timing_writes++;
          data = {24'h0, random_timing(random_range(0, 3) != 0)};
          host_write(ADDR_SHADOW_PROP_SEG, 6, {
                     16'h0, random_sam_code(), random_mode_code(), data[39:8]});
        end
        25: begin
          if (random_range(0, 1) == 0) host_write(ADDR_IRQ_MASK2, 1, 64'($urandom));
          else host_write(ADDR_FLAGS2, 1, 64'($urandom));
        end
        26, 27: begin
          // switch the frame format; the switch takes effect from the next frame
          spi_crc_toggles++;
          host_write(ADDR_CONTROL, 1, 64'(control_byte(1'b0, 1'b0, !u_model.crc_en_r)));
        end
        28, 29: begin
          // a corrupted or cut CRC write: one flipped bit, cut at a byte boundary, cut with its
          // own CRC after the cut, a LEN that does not match or is out of range, the format
          // without LEN
          spi_crc_bad++;
          count = random_range(1, SPI_MAX);
          data  = {$urandom, $urandom};
          first = random_range(0, 127);
          case (random_range(
              0, 7
          ))
            0, 1, 2: crc_write(7'(first), count, data, random_range(0, 8 * (count + 3) - 1), -1);
            3: crc_write(7'(first), count, data, -1, random_range(1, count + 2));
            4: crc_write_crafted(7'(first), 8'(count), random_range(0, count - 1), data);
            5: begin
              case (random_range(
                  0, 2
              ))
                0: crc_write_crafted(7'(first), 8'h00, random_range(0, 1), data);
                1: crc_write_crafted(7'(first), 8'(SPI_MAX + 1), SPI_MAX + 1, data);
                default: crc_write_crafted(7'(first), 8'(count), count + random_range(1, 2), data);
              endcase
            end
            default: begin
              // mostly a LEN mismatch; applied when the first data byte is the byte count less
              // one
              if (random_range(0, 1) == 0) data[7:0] = 8'(count - 1);
              spi_crc_without_len++;
              crc_write_without_len(7'(first), count, data);
            end
          endcase
        end
        30: begin
          // the other frame format than the one in force
          spi_crc_bad++;
          if (u_model.crc_en_r) begin
            if (random_range(0, 1) == 0)
              u_harness.u_spi.write_regs(ADDR_IRQ_MASK, 1, 64'($urandom));
            else
              u_harness.u_spi.read_regs(7'(random_range(0, 127)), random_range(1, SPI_MAX), data);
          end else begin
            if (random_range(0, 1) == 0) crc_write(ADDR_FLAGS2, 1, 64'($urandom), -1, -1);
            else crc_read(7'(random_range(0, 127)), 8'(random_range(1, 3)), random_range(1, 4));
          end
        end
        31: begin
          // CRC read with a bad LEN or a frame length that does not match it
          spi_crc_bad++;
          case (random_range(
              0, 2
          ))
            0: crc_read(7'(random_range(0, 127)), 8'h00, random_range(1, 3));
            1: crc_read(7'(random_range(0, 127)), 8'(random_range(SPI_MAX + 1, 255)), SPI_MAX + 1);
            default: begin
              count = random_range(1, SPI_MAX);
              crc_read(7'(random_range(0, 127)), 8'(count), count + 1 + random_range(-count, 2));
            end
          endcase
        end
        32: begin
          // a lock attempt now and then, at least one in the second half of the run; otherwise
          // clear the counters and the second flags
          if ((random_range(
                  0, 4
              ) == 0) || ((u_model.model_lock_sets == 0) && (cycle > RUN_CYCLES / 2))) begin
            spi_lock_attempts++;
            host_write(ADDR_CONTROL, 1, 64'(control_byte(1'b0, 1'b1, u_model.crc_en_r)));
          end else begin
            spi_clears++;
            host_write(ADDR_CONTROL, 5, {
                       24'h0, 8'h0F, 8'h00, 8'h7F, 8'h00, control_byte(1'b1, 1'b0, u_model.crc_en_r)
                       });
          end
        end
        33, 34: begin
          // the registers of the modes, the second flags and the statistics
          spi_new_reads++;
          case (random_range(
              0, 3
          ))
            0: host_read(ADDR_FLAGS2, SPI_MAX);
            1: host_read(ADDR_SHADOW_MODE, 4);
            2: host_read(ADDR_ACTIVE_MODE, 2);
            default:
            host_read(7'(random_range(int'(ADDR_SNAPSHOT_FIRST), int'(ADDR_SNAPSHOT_LAST))),
                      random_range(1, SPI_MAX));
          endcase
        end
        35: begin
          // every register from 0x00 to the end of the snapshot
          spi_new_reads++;
          for (int base = 0; base <= int'(ADDR_SNAPSHOT_LAST); base += SPI_MAX) begin
            host_read(7'(base), SPI_MAX);
          end
        end
        default: begin
          u_harness.u_spi.read_regs(ADDR_STATUS, random_range(1, 3), data);
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Resets at random times, mid-frame and mid-SPI-frame included
  // ---------------------------------------------------------------------------------------------
  task automatic reset_process();
    int gap;
    while (running) begin
      gap = random_range(RESET_MIN_GAP_CLOCKS, RESET_MAX_GAP_CLOCKS);
      while (running && (gap > 0)) begin
        @(negedge clk);
        gap--;
      end
      if (!running) break;
      resets_applied++;
      rst_n = 1'b0;
      repeat (random_range(1, 6)) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main sequence and watchdog
  // ---------------------------------------------------------------------------------------------

  function automatic string error_kind_text();
    string text;
    text = "";
    for (int index = 0; index < int'(ERR_KINDS); index++) begin
      text = $sformatf("%s %s=%0d", text, error_kind_e'(index), error_kind_count[index]);
    end
    return text;
  endfunction

  task automatic require_event(input string name, input int unsigned count, inout int errors);
    if (count == 0) begin
      errors++;
      $display("ERROR tb_top_random: no %s in this run, the regression did not exercise it", name);
    end
  endtask

  initial begin : p_main
    int seed;
    int errors;
    int unsigned cases;
    $timeformat(-9, 1, "", 0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_harness.u_spi.set_seed(seed);
    running = 1'b1;
    rst_n = 1'b0;
    tx_bit = RECESSIVE;
    tx_enable = 1'b0;
    node_idle_bit = RECESSIVE;
    node_idle_enable = 1'b0;
    node_abort_on_error = 1'b0;
    nodes_connected = 1'b0;
    episodes_error = 0;
    episodes_error_deferred = 0;
    foreach (error_kind_count[index]) error_kind_count[index] = 0;
    error_frames = 0;
    overload_frames = 0;
    detected_error_flags = 0;
    error_traffic_mismatches = 0;
    error_hs_rises = 0;
    error_idle_rises = 0;
    error_commits = 0;
    error_node_bit_errors = 0;
    error_episodes_on_bus = 0;
    hs_after_delimiter = 0;
    error_episode_clocks = 0;
    idle_after_delimiter = 0;
    delimiter_before_hs = 1'b0;
    delimiter_before_idle = 1'b0;
    episodes_remote = 0;
    episodes_node = 0;
    episodes_collision = 0;
    episodes_stuck_bus = 0;
    episodes_stuck_node = 0;
    episodes_idle = 0;
    spi_ops = 0;
    spi_bad = 0;
    spi_timing_writes = 0;
    resets_applied = 0;
    spi_mode_writes = 0;
    spi_crc_frames = 0;
    spi_crc_bad = 0;
    spi_crc_toggles = 0;
    spi_crc_crafted = 0;
    spi_crc_without_len = 0;
    spi_lock_attempts = 0;
    spi_clears = 0;
    spi_new_reads = 0;
    spi_long_quantum = 0;
    u_model.set_scenario("random regression");
    // Random initial state for a few clocks, then reset
    repeat (4) @(negedge clk);
    // The remote nodes stay off the bus until an error-traffic episode; the errors they detect
    // are traffic, not failures
    u_sender.pause_node();
    u_witness.pause_node();
    u_sender.engine.report_errors  = 1'b0;
    u_witness.engine.report_errors = 1'b0;
    // The remote nodes' clocks run free: their edges reach i_can_rx off the DUT's clock edges,
    // where model and DUT would race
    u_harness.guard_dut_rxd();
    set_loop_delay(200);
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    fork
      traffic_process();
      spi_process();
      reset_process();
      begin
        wait (cycle >= RUN_CYCLES);
        running = 1'b0;
      end
    join
    repeat (2000) @(negedge clk);
    errors = int'(u_model.errors);
    $display("EPISODES remote=%0d node=%0d collision=%0d stuck_bus=%0d stuck_node=%0d idle=%0d",
             episodes_remote, episodes_node, episodes_collision, episodes_stuck_bus,
             episodes_stuck_node, episodes_idle);
    $display("SPI operations=%0d bad frames=%0d timing writes=%0d resets=%0d", spi_ops, spi_bad,
             spi_timing_writes, resets_applied);
    $display("MODEL clock checks=%0d read checks=%0d errors=%0d", u_model.pin_checks,
             u_model.read_checks, u_model.errors);
    $display("MODEL commits=%0d refusals=%0d drops=%0d writes=%0d reads=%0d resets=%0d",
             u_model.model_commits, u_model.model_refusals, u_model.model_drops,
             u_model.model_writes, u_model.model_reads, u_model.model_resets);
    $display("MODEL hard syncs=%0d resyncs=%0d limited=%0d bit errors=%0d bus timeouts=%0d %s%0d",
             u_model.model_hard_syncs, u_model.model_resyncs, u_model.model_limited,
             u_model.model_bit_errors, u_model.model_bus_timeouts, "tx timeouts=",
             u_model.model_tx_timeouts);
    $display("MODEL commit clocks held by readiness=%0d by an SPI frame=%0d, commits %s%0d",
             u_model.ready_blocked_clocks, u_model.busy_blocked_clocks,
             "within one bit of readiness=", u_model.ready_edge_commits);
    $display("MODEL clearing writes in an event clock: FLAGS %0d, CLEAR_COUNTERS %0d",
             u_model.w1c_with_event, u_model.clear_with_event);
    $display("SPI mode writes=%0d CRC frames sent=%0d bad CRC frames=%0d CRC switches=%0d %s%0d",
             spi_mode_writes, spi_crc_frames, spi_crc_bad, spi_crc_toggles, "lock attempts=",
             spi_lock_attempts);
    $display("SPI clearing writes=%0d reads of the new registers=%0d long-quantum sets=%0d",
             spi_clears, spi_new_reads, spi_long_quantum);
    $display("SPI CRC writes with a residue of 0 and a LEN that must drop them=%0d %s%0d",
             spi_crc_crafted, "in the format without LEN=", spi_crc_without_len);
    $display("MODEL commits by mode NORMAL=%0d LISTEN_ONLY=%0d LOOPBACK_INTERNAL=%0d %s%0d",
             u_model.mode_commits[0], u_model.mode_commits[1], u_model.mode_commits[2],
             "LOOPBACK_EXTERNAL=", u_model.mode_commits[3]);
    $display("MODEL clocks by mode NORMAL=%0d LISTEN_ONLY=%0d LOOPBACK_INTERNAL=%0d %s%0d",
             u_model.mode_clocks[0], u_model.mode_clocks[1], u_model.mode_clocks[2],
             "LOOPBACK_EXTERNAL=", u_model.mode_clocks[3]);
    $display("MODEL mode refusals=%0d triple-sampled bits=%0d majority overrides=%0d",
             u_model.model_mode_refusals, u_model.model_sam_clocks, u_model.model_sam_overrides);
    $display("MODEL loop-delay records=%0d late=%0d lock sets=%0d locked writes=%0d",
             u_model.model_loop_records, u_model.model_loop_late, u_model.model_lock_sets,
             u_model.model_locked_writes);
    $display("MODEL CRC frames=%0d writes=%0d reads=%0d errors=%0d drops=%0d clears=%0d",
             u_model.model_crc_frames, u_model.model_crc_writes, u_model.model_crc_reads,
             u_model.model_crc_errors, u_model.model_crc_drops, u_model.model_clears);
    $display("MODEL snapshot reads=%0d bytes read from the new registers=%0d",
             u_model.snapshot_reads, u_model.new_register_reads);
    $display("MODEL largest committed prescaler=%0d commits with a prescaler above 64=%0d",
             u_model.largest_committed_prescaler, u_model.long_quantum_commits);
    $display("FIGURE tb_top_random mode_commits=%0d/%0d/%0d/%0d loop_records=%0d %s%0d",
             u_model.mode_commits[0], u_model.mode_commits[1], u_model.mode_commits[2],
             u_model.mode_commits[3], u_model.model_loop_records, "crc_errors=",
             u_model.model_crc_errors);
    $display("FLAG TRAFFIC episodes=%0d received (not internal loopback)=%0d %s%0d by kind%s",
             episodes_error, error_episodes_on_bus, "deferred on long bits=",
             episodes_error_deferred, error_kind_text());
    $display("FLAG TRAFFIC after a delimiter: hard-sync enables=%0d bus idles=%0d, clocks=%0d",
             hs_after_delimiter, idle_after_delimiter, error_episode_clocks);
    $display("FLAG TRAFFIC flags detected by the remote nodes=%0d %s%0d %s%0d %s%0d %s%0d",
             detected_error_flags, "hard-sync enables=", error_hs_rises, "bus idles=",
             error_idle_rises, "commits=", error_commits, "node bit errors=",
             error_node_bit_errors);
    $display("FIGURE tb_top_random error_frames=%0d overload_frames=%0d %s%0d target=0",
             error_frames, overload_frames, "error_traffic_mismatches=", error_traffic_mismatches);
    require_event("commit", u_model.model_commits, errors);
    require_event("refused set", u_model.model_refusals, errors);
    require_event("dropped SPI frame", u_model.model_drops, errors);
    require_event("hard sync", u_model.model_hard_syncs, errors);
    require_event("resync", u_model.model_resyncs, errors);
    require_event("limited resync", u_model.model_limited, errors);
    require_event("bit error", u_model.model_bit_errors, errors);
    require_event("bus dominant timeout", u_model.model_bus_timeouts, errors);
    require_event("transmit dominant timeout", u_model.model_tx_timeouts, errors);
    require_event("reset in operation", resets_applied, errors);
    require_event("commit to LISTEN_ONLY", u_model.mode_commits[MODE_LISTEN_ONLY], errors);
    require_event("commit to LOOPBACK_INTERNAL", u_model.mode_commits[MODE_LOOPBACK_INTERNAL],
                  errors);
    require_event("commit to LOOPBACK_EXTERNAL", u_model.mode_commits[MODE_LOOPBACK_EXTERNAL],
                  errors);
    require_event("refusal of an illegal mode or SAM code", u_model.model_mode_refusals, errors);
    require_event("triple-sampled bit", u_model.model_sam_clocks, errors);
    require_event("loop-delay record", u_model.model_loop_records, errors);
    require_event("configuration lock", u_model.model_lock_sets, errors);
    require_event("locked write", u_model.model_locked_writes, errors);
    require_event("CRC-protected write", u_model.model_crc_writes, errors);
    require_event("CRC-protected read", u_model.model_crc_reads, errors);
    require_event("SPI CRC error", u_model.model_crc_errors, errors);
    require_event("CLEAR_COUNTERS", u_model.model_clears, errors);
    require_event("snapshot read", u_model.snapshot_reads, errors);
    require_event("commit of a prescaler above 64", u_model.long_quantum_commits, errors);
    require_event("error frame of a remote node", error_frames, errors);
    require_event("overload frame of a remote node", overload_frames, errors);
    require_event("hard-sync enable in error traffic", error_hs_rises, errors);
    require_event("bus idle in error traffic", error_idle_rises, errors);
    require_event("error-traffic episode received on the bus", error_episodes_on_bus, errors);
    require_event("hard-sync enable after a delimiter", hs_after_delimiter, errors);
    require_event("bus idle after a delimiter", idle_after_delimiter, errors);
    cases = u_model.pin_checks + u_model.read_checks;
    $display("RESULT tb_top_random cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_random: %0d errors", errors);
  end

  // Assertions: strobe ordering of the bit interface
  a_points_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.tx_point && u_harness.sample_point))
  else $error("o_tx_point and o_sample_point in one clock");
  a_bit_error_at_sample :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.bit_error |-> u_harness.sample_point)
  else $error("o_bit_error without o_sample_point");
  a_one_sync_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync in one clock");

endmodule
