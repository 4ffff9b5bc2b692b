// Error and overload traffic at +1 % and -1 % remote bit rate: active error flags (superposed up
// to 12 bits), error and overload delimiters and overload frames mixed into frame traffic from
// two remote nodes, with timing sets written over SPI meanwhile. Checks hard-sync enable after 10
// and bus idle after 11 recessive samples, the commit at the first idle bit end, and the frames.
`timescale 1ns / 1ps
module tb_top_error_traffic;
  import olive_sync_pkg::*;
  import olive_sync_tb_can_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int BIT_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                               + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;
  localparam real BIT_NS = CLOCK_PERIOD_NS * BIT_CLOCKS;
  localparam int NODES = 3;
  localparam int SENDER_NODE = 1;
  localparam int WITNESS_NODE = 2;
  localparam int PHASES = 2;
  localparam real OFFSET_PPM[PHASES] = '{10000.0, -10000.0};
  localparam int ROUNDS = 16;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_BITS = 14;
  localparam int FRAME_WAIT_BITS = 400;
  localparam int WATCHDOG_CLOCKS = 6_000_000;
  localparam int LOOP_MIN_NS = 100;
  localparam int LOOP_MAX_NS = 400;
  localparam int QUARTERS = 4;
  // Two timing sets of the same 80-clock bit: the default (SP 65) and a 20-quantum set (SP 64),
  // with operating modes NORMAL and LOOPBACK_EXTERNAL, which drives and receives as NORMAL
  localparam int SETS = 2;
  localparam int SET_PRESCALER[SETS] = '{DEFAULT_PRESCALER, 4};
  localparam int SET_PROP_SEG[SETS] = '{DEFAULT_PROP_SEG, 9};
  localparam int SET_PHASE_SEG1[SETS] = '{DEFAULT_PHASE_SEG1, 6};
  localparam int SET_PHASE_SEG2[SETS] = '{DEFAULT_PHASE_SEG2, 4};
  localparam int SET_SJW[SETS] = '{DEFAULT_SJW, 4};
  localparam int SET_MODE[SETS] = '{MODE_NORMAL, MODE_LOOPBACK_EXTERNAL};
  localparam int CONFIG_BYTES = 7;
  // Commit timing around an SPI frame, a shadow write and the receive path, in clocks
  localparam int SHADOW_READY_CLOCKS = 11;
  localparam int TIMING_MARGIN_CLOCKS = 3;
  localparam int RX_QUIET_CLOCKS = SYNC_STAGES + DEFAULT_PRESCALER + 4;
  localparam int HISTORY = 32;
  // Errors seen by any node must follow a requested flag within this many bits
  localparam int ERROR_WINDOW_BITS = 13;
  localparam real MASK_BEFORE_BITS = 1.5;
  localparam int CONFIG_WRITE_BITS_MAX = 60;
  localparam int GAP_CHOICES = 4;
  localparam int GAP_BITS[GAP_CHOICES] = '{0, 1, 5, 15};
  localparam int EOF_FLAG_BITS_MAX = EOF_BITS - 2;

  typedef enum int {
    EV_WITNESS_FLAG_IN_FRAME,
    EV_SENDER_FLAG_IN_FRAME,
    EV_FLAG_IN_DUT_FRAME,
    EV_FLAG_IN_EOF,
    EV_OVERLOAD,
    EV_ERROR_THEN_OVERLOAD,
    EV_FLAG_NEAR_CRC_END,
    EV_CLEAN,
    EV_KINDS
  } event_e;

  typedef enum int {
    COMMIT_MUST_NOT,
    COMMIT_MAY,
    COMMIT_MUST
  } commit_e;

  logic clk;
  logic rst_n;

  logic can_rx;

  // Bus side
  logic [NODES-1:0] node_txd;
  logic [NODES-1:0] node_rxd;

  // Node n > 0 is remote n - 1 of the harness
  olive_sync_tb_harness #(
      .NAME           ("tb_top_error_traffic"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .STREAM         (1'b1),
      .REMOTES        (NODES - 1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd(node_txd[NODES-1:SENDER_NODE]),
      .o_remote_rxd(node_rxd[NODES-1:SENDER_NODE]),
      .o_bus_line  ()
  );

  olive_sync_tb_remote_node #(
      .NAME("sender")
  ) u_sender (
      .i_rxd(node_rxd[SENDER_NODE]),
      .o_txd(node_txd[SENDER_NODE])
  );

  olive_sync_tb_remote_node #(
      .NAME("witness")
  ) u_witness (
      .i_rxd(node_rxd[WITNESS_NODE]),
      .o_txd(node_txd[WITNESS_NODE])
  );

  int errors;
  int cases;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endfunction

  function automatic int set_sp(input int set);
    return (SYNC_SEG_TQ + SET_PROP_SEG[set] + SET_PHASE_SEG1[set]) * SET_PRESCALER[set];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pin monitor: run of recessive sample values, hard-sync and bus-idle levels, the sample clock
  // of every bit, and the commit of a written timing set, all against the specification
  // ---------------------------------------------------------------------------------------------
  longint clock_count;
  bit monitor_on;
  int recessive_run;
  int dominant_run;
  int last_dominant_run;
  bit last_sample_idle;
  bit hard_sync_in_interval;
  bit sync_since_sample;
  bit sync_since_tx;
  bit tx_seen;
  longint last_tx_clock;
  logic rx_history[HISTORY];
  logic [1:0] mode_prev;
  longint mode_change_clock;
  bit skip_clock;
  // SPI frame in progress, from the CS_n level at the pins
  bit cs_low;
  longint cs_fall_clock;
  longint cs_rise_clock;
  bit shadow_write_frame;
  // Model of the configuration: pending write, its set, the set in use
  bit pending_model;
  longint pending_apply_clock;
  int pending_set;
  int active_set;
  int commits;
  int commits_checked_must;
  int commit_min_run;
  bit commit_seen_since_read;
  // Figures
  int hs_rises;
  int hs_rise_bad;
  int idle_rises;
  int idle_rise_bad;
  int hs_after_delimiter;
  int idle_after_delimiter;
  int sp_checks;
  int hard_sync_checks;
  int sample_checks;
  int sof_in_third_bit;
  // Delimiter bookkeeping from the DUT's bit-stream engine, one clock after each sample point
  bit engine_check_due;
  bit after_delimiter;
  int dut_flag_runs[$];

  function automatic bit spi_clearly_busy(input longint at_clock);
    if (cs_low) return at_clock >= cs_fall_clock + TIMING_MARGIN_CLOCKS;
    return (at_clock >= cs_fall_clock + TIMING_MARGIN_CLOCKS) && (at_clock <= cs_rise_clock + 1);
  endfunction

  function automatic bit spi_near(input longint at_clock);
    if (cs_low) return 1'b1;
    return (at_clock >= cs_fall_clock - 1)
        && (at_clock <= cs_rise_clock + SYNC_STAGES + TIMING_MARGIN_CLOCKS + 1);
  endfunction

  function automatic bit rx_quiet(input longint at_clock);
    for (int i = 0; i < RX_QUIET_CLOCKS; i++) begin
      if (rx_history[(at_clock-i)%HISTORY] !== 1'b1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Bit boundary: o_tx_point in clock t, so position 0 was t - 1 and the bit end t - 2
  function automatic void check_boundary(input longint t);
    longint  end_clock;
    longint  ready_clock;
    bit      committed;
    bit      edge_start;
    commit_e expected;
    end_clock   = t - 2;
    committed   = (mode_change_clock == t - 1);
    edge_start  = u_harness.hard_sync || u_harness.resync;
    ready_clock = pending_apply_clock + SHADOW_READY_CLOCKS;
    if (!pending_model || !last_sample_idle || edge_start || spi_clearly_busy(
            end_clock
        ) || (end_clock < ready_clock - TIMING_MARGIN_CLOCKS)) begin
      expected = COMMIT_MUST_NOT;
    end else if (!sync_since_sample && !spi_near(
            end_clock
        ) && rx_quiet(
            end_clock
        ) && (end_clock >= ready_clock + TIMING_MARGIN_CLOCKS)) begin
      expected = COMMIT_MUST;
    end else begin
      expected = COMMIT_MAY;
    end
    if (committed) begin
      cases++;
      commits++;
      if (recessive_run < commit_min_run) commit_min_run = recessive_run;
      if (expected == COMMIT_MUST_NOT) begin
        fail($sformatf(
             "commit at clock %0d not allowed (pending %0d, bus idle %0d, run %0d, edge %0d)",
             end_clock,
             pending_model,
             last_sample_idle,
             recessive_run,
             edge_start
             ));
      end
      if (u_harness.mode !== 2'(SET_MODE[pending_set])) begin
        fail($sformatf("o_mode %0d after commit, written %0d", u_harness.mode, SET_MODE[pending_set]
             ));
      end
      if (expected == COMMIT_MUST) commits_checked_must++;
      active_set = pending_set;
      pending_model = 1'b0;
      commit_seen_since_read = 1'b1;
      $display("COMMIT set=%0d at clock %0d after %0d recessive samples (%s)", active_set,
               end_clock, recessive_run, expected.name());
    end else if (expected == COMMIT_MUST) begin
      cases++;
      fail($sformatf(
           "no commit at the idle bit end of clock %0d (run %0d, pending since clock %0d)",
           end_clock,
           recessive_run,
           pending_apply_clock
           ));
    end
  endfunction

  function automatic void check_sample();
    bit value;
    bit expect_hs;
    bit expect_idle;
    int run_before;
    value = u_harness.sampled_bit;
    run_before = recessive_run;
    sample_checks++;
    // Every SOF after 10 recessive samples hard-syncs; nothing else does
    hard_sync_checks++;
    if (hard_sync_in_interval != ((run_before >= HS_ENABLE_BITS) && (value == DOM))) begin
      fail($sformatf(
           "hard sync %0d before a %0d sample after %0d recessive samples",
           hard_sync_in_interval,
           value,
           run_before
           ));
    end
    // A start of frame in the third intermission bit: a faster remote after a long recessive run
    if (hard_sync_in_interval && (run_before == HS_ENABLE_BITS)) sof_in_third_bit++;
    if (value == REC) begin
      if (recessive_run < BUS_IDLE_BITS) recessive_run++;
      if (dominant_run > 0) last_dominant_run = dominant_run;
      dominant_run = 0;
    end else begin
      recessive_run = 0;
      dominant_run++;
    end
    expect_hs   = recessive_run >= HS_ENABLE_BITS;
    expect_idle = recessive_run >= BUS_IDLE_BITS;
    if (u_harness.hs_enabled !== expect_hs) begin
      fail($sformatf(
           "o_hs_enabled %b after %0d recessive samples", u_harness.hs_enabled, recessive_run));
      if (u_harness.hs_enabled === 1'b1) hs_rise_bad++;
    end
    if (u_harness.bus_idle !== expect_idle) begin
      fail($sformatf("o_bus_idle %b after %0d recessive samples", u_harness.bus_idle, recessive_run
           ));
      if (u_harness.bus_idle === 1'b1) idle_rise_bad++;
    end
    if ((recessive_run == HS_ENABLE_BITS) && (run_before == HS_ENABLE_BITS - 1)) hs_rises++;
    if ((recessive_run == BUS_IDLE_BITS) && (run_before == BUS_IDLE_BITS - 1)) idle_rises++;
    last_sample_idle = u_harness.bus_idle;
    // Sample clock SP after the bit start when nothing synchronized in between
    if (tx_seen && !sync_since_tx) begin
      sp_checks++;
      if (clock_count - last_tx_clock != set_sp(active_set)) begin
        fail($sformatf(
             "sample point %0d clocks after the transmit point, set %0d has SP %0d",
             clock_count - last_tx_clock,
             active_set,
             set_sp(
                 active_set
             )
             ));
      end
    end
    hard_sync_in_interval = 1'b0;
    sync_since_sample = 1'b0;
    engine_check_due = 1'b1;
  endfunction

  // The DUT's bit-stream engine has taken the sample: delimiter and intermission positions
  function automatic void check_engine_state();
    can_node_engine dut_engine;
    dut_engine = u_harness.u_stream.engine;
    if ((dut_engine.state == ST_ERROR_DELIM) && (dut_engine.state_bits == 1)) begin
      dut_flag_runs.push_back(last_dominant_run);
    end
    if (dut_engine.state == ST_ERROR_DELIM) after_delimiter = 1'b1;
    if (after_delimiter && (dut_engine.state == ST_INTERMISSION)
        && (dut_engine.state_bits == INTERMISSION_BITS - 1)) begin
      // Delimiter and two intermission bits: hard sync enabled from this sample on
      cases++;
      hs_after_delimiter++;
      if ((recessive_run != HS_ENABLE_BITS) || (u_harness.hs_enabled !== 1'b1)) begin
        fail($sformatf(
             "second intermission bit after a delimiter: run %0d, o_hs_enabled %b",
             recessive_run,
             u_harness.hs_enabled
             ));
      end
    end else if (after_delimiter && (dut_engine.state == ST_IDLE)
                 && (recessive_run == BUS_IDLE_BITS)) begin
      cases++;
      idle_after_delimiter++;
      if (u_harness.bus_idle !== 1'b1)
        fail("third intermission bit after a delimiter: no bus idle");
      after_delimiter = 1'b0;
    end else if ((dut_engine.state != ST_ERROR_DELIM) && (dut_engine.state != ST_INTERMISSION))
    begin
      after_delimiter = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    clock_count++;
    rx_history[clock_count%HISTORY] = can_rx;
    cs_low = (u_harness.spi_cs_n === 1'b0);
    if (!rst_n || skip_clock) begin
      skip_clock = !rst_n;
      recessive_run = 0;
      dominant_run = 0;
      last_sample_idle = 1'b0;
      hard_sync_in_interval = 1'b0;
      sync_since_sample = 1'b0;
      sync_since_tx = 1'b0;
      tx_seen = 1'b0;
      pending_model = 1'b0;
      active_set = 0;
      engine_check_due = 1'b0;
      after_delimiter = 1'b0;
      mode_prev = u_harness.mode;
      mode_change_clock = -1;
    end else if (monitor_on) begin
      if (engine_check_due) begin
        engine_check_due = 1'b0;
        check_engine_state();
      end
      if (u_harness.mode !== mode_prev) mode_change_clock = clock_count;
      if ((mode_change_clock == clock_count - 1) && !u_harness.tx_point) begin
        fail("o_mode changed, but the next clock is not a transmit point");
      end
      if (u_harness.hard_sync) hard_sync_in_interval = 1'b1;
      if (u_harness.hard_sync || u_harness.resync) sync_since_sample = 1'b1;
      if (u_harness.tx_point) begin
        check_boundary(clock_count);
        tx_seen = 1'b1;
        last_tx_clock = clock_count;
        sync_since_tx = 1'b0;
      end else if (u_harness.hard_sync || u_harness.resync) begin
        sync_since_tx = 1'b1;
      end
      if (u_harness.sample_point) check_sample();
      mode_prev = u_harness.mode;
    end else begin
      mode_prev = u_harness.mode;
    end
  end

  // CS_n edges at the pins, in monitor clocks
  always @(negedge u_harness.spi_cs_n) cs_fall_clock = clock_count + 1;
  always @(posedge u_harness.spi_cs_n) begin
    cs_rise_clock = clock_count + 1;
    if (shadow_write_frame) begin
      pending_apply_clock = cs_rise_clock + SYNC_STAGES + 1;
      pending_model = 1'b1;
      shadow_write_frame = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus trace for the independent decoder: the bus level, recessive during error episodes
  // ---------------------------------------------------------------------------------------------
  realtime line_time[$];
  logic line_value[$];
  always @(u_harness.bus_line) begin
    line_time.push_back($realtime);
    line_value.push_back(u_harness.bus_line);
  end

  realtime mask_start[$];
  realtime mask_end  [$];

  function automatic void collect_episodes(input can_node_engine engine);
    for (int i = 0; i < engine.episode_start.size(); i++) begin
      mask_start.push_back(engine.episode_start[i] - MASK_BEFORE_BITS * BIT_NS);
      mask_end.push_back((i < engine.episode_end.size()) ? engine.episode_end[i] : $realtime);
    end
  endfunction

  function automatic bit masked(input realtime at);
    foreach (mask_start[i]) if ((at >= mask_start[i]) && (at < mask_end[i])) return 1'b1;
    return 1'b0;
  endfunction

  // One value per nanosecond, the last level in it; a mask boundary counts as a change
  function automatic bit write_decoder_trace(input string path);
    int fd;
    realtime event_time[$];
    longint last_ns;
    logic last_level;
    logic level;
    int line_index;
    fd = $fopen(path, "w");
    if (fd == 0) return 1'b0;
    foreach (line_time[i]) event_time.push_back(line_time[i]);
    foreach (mask_start[i]) begin
      event_time.push_back(mask_start[i]);
      event_time.push_back(mask_end[i]);
    end
    event_time.sort();
    $fdisplay(fd, "$timescale 1ns $end");
    $fdisplay(fd, "$scope module bus $end");
    $fdisplay(fd, "$var wire 1 ! can_bus $end");
    $fdisplay(fd, "$upscope $end");
    $fdisplay(fd, "$enddefinitions $end");
    $fdisplay(fd, "#0");
    $fdisplay(fd, "$dumpvars");
    $fdisplay(fd, "1!");
    $fdisplay(fd, "$end");
    last_ns = 0;
    last_level = 1'b1;
    line_index = 0;
    level = 1'b1;
    foreach (event_time[i]) begin
      longint now_ns;
      logic   out_level;
      while ((line_index < line_time.size()) && (line_time[line_index] <= event_time[i])) begin
        level = line_value[line_index];
        line_index++;
      end
      out_level = masked(event_time[i]) ? 1'b1 : level;
      now_ns = longint'(event_time[i]);
      if (now_ns < last_ns) now_ns = last_ns;
      if (out_level !== last_level) begin
        if (now_ns > last_ns) $fdisplay(fd, "#%0d", now_ns);
        $fdisplay(fd, "%b!", out_level);
        last_ns = now_ns;
        last_level = out_level;
      end
    end
    $fdisplay(fd, "#%0d", longint'($realtime) + 1);
    $fclose(fd);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------------
  can_trace_log bus_log;
  int seed;
  string outdir;
  int rounds_run;
  int flags_requested;
  int overloads_requested;
  int error_requests;
  int longest_superposed;
  int shortest_superposed;
  int superposed_checked;
  int frames_checked;
  int reads_checked;
  real loop_ns;

  task automatic wait_bits(input int bits);
    #(BIT_NS * bits);
  endtask

  function automatic bit all_quiet();
    return u_sender.engine.quiet() && u_witness.engine.quiet() && u_harness.u_stream.engine.quiet();
  endfunction

  task automatic wait_quiet(input string what);
    int waited;
    waited = 0;
    while (!all_quiet()) begin
      wait_bits(1);
      waited++;
      if (waited > FRAME_WAIT_BITS) begin
        fail($sformatf(
             "%s: traffic did not finish (sender %s, witness %s, dut %s)",
             what,
             u_sender.engine.state.name(),
             u_witness.engine.state.name(),
             u_harness.u_stream.engine.state.name()
             ));
        return;
      end
    end
  endtask

  task automatic write_config(input int set);
    logic [63:0] data;
    logic [63:0] status;
    data = '0;
    data[7:0] = 8'(SET_PRESCALER[set]);
    data[15:8] = 8'(SET_PROP_SEG[set]);
    data[23:16] = 8'(SET_PHASE_SEG1[set]);
    data[31:24] = 8'(SET_PHASE_SEG2[set]);
    data[39:32] = 8'(SET_SJW[set]);
    data[47:40] = 8'(SET_MODE[set]);
    data[55:48] = 8'h00;
    pending_set = set;
    @(negedge clk);
    shadow_write_frame = 1'b1;
    u_harness.u_spi.write_regs(ADDR_SHADOW_PRESCALER, CONFIG_BYTES, data);
    $display("WRITE set=%0d during %s at %0.0f ns", set, u_harness.u_stream.engine.state.name(),
             $realtime);
    // Still inside the traffic: the write is pending
    u_harness.spi_read(ADDR_STATUS, 1, status);
    cases++;
    if (!status[STATUS_SHADOW_PENDING] && pending_model) begin
      fail($sformatf("STATUS 0x%02x: shadow not pending after the write", status[7:0]));
    end
  endtask

  // After a commit: the ACTIVE_* registers, the mode, CONFIG_COMMITTED; then the flag is cleared
  task automatic check_committed();
    logic [63:0] data;
    logic [63:0] flags;
    logic [63:0] status;
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, CONFIG_BYTES, data);
    u_harness.spi_read(ADDR_FLAGS, 1, flags);
    u_harness.spi_read(ADDR_STATUS, 1, status);
    reads_checked++;
    cases++;
    if ((int'(data[7:0]) != SET_PRESCALER[active_set])
        || (int'(data[15:8]) != SET_PROP_SEG[active_set])
        || (int'(data[23:16]) != SET_PHASE_SEG1[active_set])
        || (int'(data[31:24]) != SET_PHASE_SEG2[active_set])
        || (int'(data[39:32]) != SET_SJW[active_set])
        || (int'(data[47:40]) != SET_MODE[active_set]) || (data[55:48] != 8'h00)) begin
      fail($sformatf("ACTIVE_* read 0x%014x, set %0d expected", data[55:0], active_set));
    end
    if (!flags[FLAG_CONFIG_COMMITTED] || flags[FLAG_CONFIG_REFUSED]) begin
      fail($sformatf("FLAGS 0x%02x after a commit", flags[7:0]));
    end
    if (status[STATUS_SHADOW_PENDING]) fail("STATUS: shadow still pending after the commit");
    u_harness.spi_write(ADDR_FLAGS, 1, 64'(1 << FLAG_CONFIG_COMMITTED));
    commit_seen_since_read = 1'b0;
  endtask

  // Stuffed bits of a frame, SOF first
  function automatic int stuffed_length(input can_frame frame, ref bit stuffed[$]);
    bit bits[$];
    bit is_stuff[$];
    int unstuffed_index[$];
    frame.unstuffed_bits(bits);
    stuff_bits(bits, stuffed, is_stuff, unstuffed_index);
    return stuffed.size();
  endfunction

  // Dominant stuffed bits right before the bit the flag replaces
  function automatic int dominant_before(input bit stuffed[$], input int last_index);
    int count;
    count = 0;
    for (int i = last_index; i >= 0; i--) begin
      if (stuffed[i] != DOM) break;
      count++;
    end
    return count;
  endfunction

  task automatic run_round(input event_e kind);
    can_frame frame;
    bit stuffed[$];
    int length;
    int flag_after;
    int lengths_before;
    int dut_runs_before;
    int dominant_lead;
    int expected_superposed;
    can_node_engine requester;
    bit check_superposed;
    bit write_now;
    frame = random_frame(1'b1);
    length = stuffed_length(frame, stuffed);
    // The six flag bits stay inside the stuffed bits: every receiver then sees a stuff error
    // once its run of equal bits reaches six, so the flags superpose to 12 bits less the
    // dominant bits right before them
    flag_after = $urandom_range(length - ERROR_FLAG_BITS - 1, 1);
    requester = null;
    check_superposed = 1'b0;
    dominant_lead = 0;
    expected_superposed = -1;
    write_now = !pending_model && ($urandom_range(1, 0) == 1);
    dut_runs_before = dut_flag_runs.size();
    case (kind)
      EV_WITNESS_FLAG_IN_FRAME: begin
        requester = u_witness.engine;
        // After a recessive bit: the longest superposition
        while ((flag_after < length - ERROR_FLAG_BITS - 1) && (stuffed[flag_after] != REC)) begin
          flag_after++;
        end
        u_witness.request_flag(ST_FRAME, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
        check_superposed = 1'b1;
        dominant_lead = dominant_before(stuffed, flag_after);
      end
      EV_SENDER_FLAG_IN_FRAME: begin
        requester = u_sender.engine;
        u_sender.request_flag(ST_FRAME, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
        check_superposed = 1'b1;
        dominant_lead = dominant_before(stuffed, flag_after);
      end
      EV_FLAG_IN_DUT_FRAME: begin
        requester = u_witness.engine;
        u_witness.request_flag(ST_FRAME, flag_after, 1'b0);
        u_harness.u_stream.engine.queue_frame(frame);
        check_superposed = 1'b1;
        dominant_lead = dominant_before(stuffed, flag_after);
      end
      EV_FLAG_IN_EOF: begin
        requester = u_witness.engine;
        expected_superposed = ERROR_FLAG_BITS + 1;
        flag_after = $urandom_range(EOF_FLAG_BITS_MAX, 0);
        u_witness.request_flag(ST_EOF, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
        check_superposed = 1'b1;
      end
      EV_OVERLOAD: begin
        requester = u_witness.engine;
        expected_superposed = ERROR_FLAG_BITS + 1;
        flag_after = $urandom_range(1, 0);
        u_witness.request_flag(ST_INTERMISSION, flag_after, 1'b1);
        u_sender.engine.queue_frame(frame);
        check_superposed = 1'b1;
      end
      EV_ERROR_THEN_OVERLOAD: begin
        u_sender.request_flag(ST_FRAME, flag_after, 1'b0);
        u_witness.request_flag(ST_INTERMISSION, $urandom_range(1, 0), 1'b1);
        u_sender.engine.queue_frame(frame);
      end
      EV_FLAG_NEAR_CRC_END: begin
        // Near the end of the CRC field, where the flags meet the CRC delimiter
        flag_after = $urandom_range(length - 2, length - ERROR_FLAG_BITS);
        u_witness.request_flag(ST_FRAME, flag_after, 1'b0);
        u_sender.engine.queue_frame(frame);
        u_sender.engine.queue_frame(random_frame(1'b1));
      end
      default: begin
        u_sender.engine.queue_frame(frame);
        u_sender.engine.queue_frame(random_frame(1'b1));
      end
    endcase
    $display("ROUND %s flag after %0d of %0d stuffed bits at %0.0f ns", kind.name(), flag_after,
             length, $realtime);
    if ((kind == EV_WITNESS_FLAG_IN_FRAME) || (kind == EV_SENDER_FLAG_IN_FRAME)
        || (kind == EV_FLAG_IN_DUT_FRAME)) begin
      expected_superposed = ERROR_FLAG_WAIT_MAX - dominant_lead;
    end
    if (kind != EV_CLEAN) flags_requested++;
    if ((kind != EV_CLEAN) && (kind != EV_OVERLOAD)) error_requests++;
    if ((kind == EV_OVERLOAD) || (kind == EV_ERROR_THEN_OVERLOAD)) overloads_requested++;
    lengths_before = (requester != null) ? requester.flag_lengths.size() : 0;
    // A timing set written while the frame is on the bus
    if (write_now) begin
      wait_bits($urandom_range(CONFIG_WRITE_BITS_MAX, 2));
      if (!all_quiet()) write_config(1 - active_set);
    end
    wait_quiet(kind.name());
    rounds_run++;
    if (check_superposed && (requester != null)) begin
      if (requester.flag_lengths.size() <= lengths_before) begin
        fail($sformatf("%s: the requested flag was not raised", kind.name()));
      end else begin
        int superposed;
        superposed = requester.flag_lengths[lengths_before];
        superposed_checked++;
        cases++;
        if (superposed > longest_superposed) longest_superposed = superposed;
        if (superposed < shortest_superposed) shortest_superposed = superposed;
        if ((superposed < ERROR_FLAG_BITS) || (superposed > ERROR_FLAG_WAIT_MAX)
            || ((expected_superposed >= 0) && (superposed != expected_superposed))) begin
          fail($sformatf(
               "%s: superposed flags of %0d bits, expected %0d",
               kind.name(),
               superposed,
               expected_superposed
               ));
        end
        // The DUT sampled the same dominant run: the flags and the dominant bits before them
        if (dut_flag_runs.size() <= dut_runs_before) begin
          fail($sformatf("%s: the DUT's engine saw no error delimiter", kind.name()));
        end else if (dut_flag_runs[dut_runs_before] != superposed + dominant_lead) begin
          fail($sformatf(
               "%s: the DUT sampled %0d dominant bits, expected %0d flag and %0d frame bits",
               kind.name(),
               dut_flag_runs[dut_runs_before],
               superposed,
               dominant_lead
               ));
        end
      end
    end
    wait_bits(GAP_BITS[$urandom_range(GAP_CHOICES-1, 0)]);
    if (commit_seen_since_read && all_quiet()) check_committed();
  endtask

  // Every error a node detected must follow a requested flag closely
  function automatic int unexplained_errors(input can_node_engine engine, input realtime raised[$]);
    int count;
    count = 0;
    foreach (engine.error_log[i]) begin
      bit explained;
      explained = 1'b0;
      foreach (raised[j]) begin
        if ((engine.error_log_time[i] >= raised[j])
            && (engine.error_log_time[i] <= raised[j] + ERROR_WINDOW_BITS * BIT_NS)) begin
          explained = 1'b1;
        end
      end
      if ((engine.error_log[i].substr(
              0, 8
          ) == "CRC error") || (engine.error_log[i] == "no acknowledge") ||
              (engine.error_log[i] == "bus stuck dominant after error flag")) begin
        explained = 1'b0;
      end
      if (!explained) begin
        count++;
        $display("ERROR %s: unexplained error '%s' at %0.0f ns", engine.name, engine.error_log[i],
                 engine.error_log_time[i]);
      end
    end
    return count;
  endfunction

  task automatic check_delivery(input string direction, input can_frame sent[$],
                                input can_frame received[$], inout int next_index);
    for (int i = next_index; i < sent.size(); i++) begin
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
    if (received.size() != sent.size()) begin
      fail($sformatf("%s: %0d frames sent, %0d received", direction, sent.size(), received.size()));
    end
    next_index = sent.size();
  endtask

  int sender_index;
  int dut_index;

  initial begin
    int dut_share;
    realtime raised_all[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    rounds_run = 0;
    flags_requested = 0;
    overloads_requested = 0;
    error_requests = 0;
    longest_superposed = 0;
    shortest_superposed = ERROR_FLAG_WAIT_MAX + 1;
    superposed_checked = 0;
    frames_checked = 0;
    reads_checked = 0;
    commits = 0;
    commits_checked_must = 0;
    commit_min_run = BUS_IDLE_BITS + 1;
    commit_seen_since_read = 1'b0;
    hs_rises = 0;
    hs_rise_bad = 0;
    idle_rises = 0;
    idle_rise_bad = 0;
    hs_after_delimiter = 0;
    idle_after_delimiter = 0;
    sp_checks = 0;
    hard_sync_checks = 0;
    sample_checks = 0;
    sof_in_third_bit = 0;
    clock_count = 0;
    monitor_on = 1'b0;
    skip_clock = 1'b1;
    shadow_write_frame = 1'b0;
    pending_model = 1'b0;
    pending_set = 0;
    active_set = 0;
    pending_apply_clock = 0;
    cs_fall_clock = -100;
    cs_rise_clock = -100;
    mode_change_clock = -1;
    sender_index = 0;
    dut_index = 0;
    rst_n = 1'b0;
    bus_log = new();
    #1;
    u_harness.u_stream.engine.log = bus_log;
    u_sender.engine.log = bus_log;
    u_witness.engine.log = bus_log;
    u_harness.u_stream.engine.report_errors = 1'b0;
    u_sender.engine.report_errors = 1'b0;
    u_witness.engine.report_errors = 1'b0;
    loop_ns = real'($urandom_range(LOOP_MAX_NS, LOOP_MIN_NS));
    dut_share = $urandom_range(QUARTERS - 1, 1);
    // Each node's TXD, RXD and cable take a share of the loop between the DUT and the sender
    u_harness.set_dut_delays(loop_ns * dut_share / 16.0, loop_ns * dut_share / 16.0);
    u_harness.set_dut_cable(loop_ns * dut_share / 16.0);
    for (int node = 1; node < NODES; node++) begin
      real part;
      part = loop_ns * (QUARTERS - dut_share) / 16.0 * (1.0 + 0.25 * (node - 1));
      u_harness.set_remote_delays(node - 1, part, part);
      u_harness.set_remote_cable(node - 1, part);
    end
    u_harness.guard_dut_rxd();
    u_harness.open_trace({outdir, "/tb_top_error_traffic_bus.vcd"});
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    monitor_on = 1'b1;
    wait_bits(SETTLE_BITS);

    for (int phase = 0; phase < PHASES; phase++) begin
      u_sender.set_ppm(OFFSET_PPM[phase]);
      u_witness.set_ppm(OFFSET_PPM[phase]);
      // Reset in operation between frames, while the remotes keep running
      #(CLOCK_PERIOD_NS * $urandom_range(BIT_CLOCKS * 2, 1));
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (RESET_CLOCKS) @(posedge clk);
      rst_n <= 1'b1;
      wait_bits(SETTLE_BITS);
      for (int round = 0; round < ROUNDS; round++) begin
        run_round(event_e'((round + phase * 3 + seed) % EV_KINDS));
      end
      // Idle long enough for a pending set to commit, then read it back
      wait_bits(BUS_IDLE_BITS + 4);
      if (commit_seen_since_read) check_committed();
      cases++;
      if (pending_model) fail("a written set is still pending after 15 idle bits");
      check_delivery("sender to dut", u_sender.engine.sent, u_harness.u_stream.engine.received,
                     sender_index);
      check_delivery("dut to sender", u_harness.u_stream.engine.sent, u_sender.engine.received,
                     dut_index);
      $display("PHASE offset_ppm=%0.0f rounds=%0d commits=%0d", OFFSET_PPM[phase], rounds_run,
               commits);
    end
    monitor_on = 1'b0;

    foreach (u_sender.engine.flag_raised_time[i])
    raised_all.push_back(u_sender.engine.flag_raised_time[i]);
    foreach (u_witness.engine.flag_raised_time[i])
    raised_all.push_back(u_witness.engine.flag_raised_time[i]);
    errors += unexplained_errors(u_harness.u_stream.engine, raised_all);
    errors += unexplained_errors(u_sender.engine, raised_all);
    errors += unexplained_errors(u_witness.engine, raised_all);
    errors += u_harness.u_stream.errors;
    cases++;
    if (((u_sender.engine.error_flags_raised + u_witness.engine.error_flags_raised)
         != error_requests)
        || ((u_sender.engine.overload_flags_raised + u_witness.engine.overload_flags_raised)
            != overloads_requested)) begin
      fail($sformatf(
           "%0d error and %0d overload flags requested, %0d and %0d raised",
           error_requests,
           overloads_requested,
           u_sender.engine.error_flags_raised + u_witness.engine.error_flags_raised,
           u_sender.engine.overload_flags_raised + u_witness.engine.overload_flags_raised
           ));
    end
    if ((commits == 0) || (commits_checked_must == 0)) fail("no commit checked");
    if (hs_after_delimiter == 0) fail("no delimiter followed by hard-sync enable checked");
    if (longest_superposed != ERROR_FLAG_WAIT_MAX) begin
      fail($sformatf(
           "longest superposed flag %0d bits, traffic built for %0d",
           longest_superposed,
           ERROR_FLAG_WAIT_MAX
           ));
    end
    if (frames_checked == 0) fail("no frame checked");
    cases += sample_checks + hard_sync_checks + sp_checks;

    u_harness.close_trace();
    collect_episodes(u_harness.u_stream.engine);
    collect_episodes(u_sender.engine);
    collect_episodes(u_witness.engine);
    if (!write_decoder_trace({outdir, "/tb_top_error_traffic.vcd"})) fail("cannot write the trace");
    if (!bus_log.write({outdir, "/tb_top_error_traffic.frames"})) fail("cannot write frames");
    $write("FIGURE tb_top_error_traffic sampling_errors=%0d target=0 offsets=+10000,-10000 ppm ",
           errors);
    $write("frames=%0d flags=%0d overloads=%0d superposed_flag=%0d..%0d bits (target<=%0d) ",
           bus_log.size(), flags_requested, overloads_requested, shortest_superposed,
           longest_superposed, ERROR_FLAG_WAIT_MAX);
    $write("hs_enable_after_delimiter=%0d/%0d delimiters at %0d recessive samples ",
           hs_after_delimiter, dut_flag_runs.size(), HS_ENABLE_BITS);
    $write("sof_in_third_intermission_bit=%0d ", sof_in_third_bit);
    $write("bus_idle_after_delimiter=%0d at %0d ", idle_after_delimiter, BUS_IDLE_BITS);
    $display("commits=%0d (%0d at the first idle bit end) min_recessive_before_commit=%0d",
             commits, commits_checked_must, commit_min_run);
    $display("RESULT tb_top_error_traffic cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_error_traffic failed");
  end

  // Assertions

  a_sampled_known :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.sample_point |-> !$isunknown(
      u_harness.sampled_bit
  ))
  else $error("o_sampled_bit unknown at a sample point");

  a_sync_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
