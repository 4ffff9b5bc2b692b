// Directed corner cases of olive_sync_top, every clock checked against the reference model:
// SJW limits, edges in PHASE_SEG2, hard sync in intermission, configuration commit, glitches,
// dominant timeouts, refused configurations, bad SPI frames, reset in operation, initial state,
// a mode change mid-frame, listen-only, internal loopback, triple sampling, CRC frames, the lock.
`timescale 1ns / 1ps
module tb_top_corners;
  import olive_sync_pkg::*;

  localparam int CLK_NS = 25;
  localparam int DOM_TIMEOUT = 1000;
  localparam int SPI_MAX = DEFAULT_SPI_MAX_BYTES;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int RESET_CLOCKS = 8;
  localparam int LOOP_DELAY_NS = 200;
  localparam int POLL_LIMIT = 400;
  localparam int COUNT16_LIMIT = 65535;
  localparam int COUNT8_LIMIT = 255;
  localparam int GLITCH_RUNS = 6;
  localparam int GLITCH_MAX_WIDTH_NS = 120;
  localparam int GLITCH_MIN_WIDTH_NS = 5;
  localparam logic [7:0] ALL_FLAGS = 8'h7F;
  localparam logic [7:0] STATUS_FIXED_MASK = 8'h3F;
  localparam logic [7:0] BIT_PENDING = 8'h04;
  localparam logic [7:0] BIT_VALID = 8'h08;

  // ---------------------------------------------------------------------------------------------
  // Clock, pins and bus
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic remote_line;
  logic echo_line;
  logic noise_flip;
  logic can_rx;
  logic tx_bit;
  logic tx_enable;
  int   loop_delay_ns;

  // Wired-AND of the remote node and this node's transmitter seen through the loop delay; noise
  // inverts the line while a pulse is on
  assign can_rx = (remote_line & echo_line) ^ noise_flip;
  initial echo_line = 1'b1;
  always @(u_harness.can_tx) echo_line <= #((real'(loop_delay_ns) + 0.5) * 1ns) u_harness.can_tx;

  // Rising clock edges at 12.5 ns + k x 25 ns, half a nanosecond away from every stimulus
  // edge; the harness's bus is unused here
  olive_sync_tb_harness #(
      .NAME            ("tb_top_corners"),
      .WATCHDOG_CLOCKS (WATCHDOG_CYCLES),
      .REMOTES         (1),
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (tx_bit),
      .i_tx_enable (tx_enable),
      .o_xcvr_rxd  (),
      .i_remote_txd(1'b1),
      .o_remote_rxd(),
      .o_bus_line  ()
  );

  olive_sync_tb_ref_model #(
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT)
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

  // ---------------------------------------------------------------------------------------------
  // Cycle count, event logs and the node's bit source
  // ---------------------------------------------------------------------------------------------
  longint cycle;
  longint sp_cycles[$];
  bit sp_values[$];
  bit sp_hs[$];
  bit sp_idle[$];
  longint tx_cycles[$];
  longint hs_cycles[$];
  longint rs_cycles[$];
  longint be_cycles[$];
  longint idle_rise_cycles[$];
  longint irq_rise_cycles[$];
  longint tx_fall_cycles[$];
  bit bus_idle_last;
  bit can_tx_last;
  longint mode_cycles[$];
  logic [1:0] mode_values[$];
  logic [1:0] mode_last;
  int unsigned can_tx_dominant_clocks;
  int unsigned mode_scenarios;
  int unsigned sam_cases;
  int unsigned crc_scenarios;
  int unsigned lock_scenarios;
  int unsigned ready_cases;
  bit irq_last;
  bit node_bits[$];
  bit node_idle_bit;
  bit node_idle_enable;

  initial cycle = 0;
  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    if (u_harness.sample_point) begin
      sp_cycles.push_back(cycle);
      sp_values.push_back(u_harness.sampled_bit);
      sp_hs.push_back(u_harness.hs_enabled);
      sp_idle.push_back(u_harness.bus_idle);
    end
    if (u_harness.tx_point) tx_cycles.push_back(cycle);
    if (u_harness.hard_sync) hs_cycles.push_back(cycle);
    if (u_harness.resync) rs_cycles.push_back(cycle);
    if (u_harness.bit_error) be_cycles.push_back(cycle);
    if (u_harness.bus_idle && !bus_idle_last) idle_rise_cycles.push_back(cycle);
    if (u_harness.irq && !irq_last) irq_rise_cycles.push_back(cycle);
    if (!u_harness.can_tx && can_tx_last) tx_fall_cycles.push_back(cycle);
    if (u_harness.can_tx == DOMINANT) can_tx_dominant_clocks++;
    if (rst_n && (u_harness.mode !== mode_last)) begin
      mode_cycles.push_back(cycle);
      mode_values.push_back(u_harness.mode);
    end
    mode_last = u_harness.mode;
    bus_idle_last = u_harness.bus_idle;
    irq_last = u_harness.irq;
    can_tx_last = u_harness.can_tx;
    // The bit-stream layer presents its next bit in the clock after the sample point
    if (u_harness.sample_point) begin
      if (node_bits.size() > 0) begin
        tx_bit = node_bits.pop_front();
        tx_enable = 1'b1;
      end else begin
        tx_bit = node_idle_bit;
        tx_enable = node_idle_enable;
      end
    end
  end

  task automatic clear_logs();
    sp_cycles.delete();
    sp_values.delete();
    sp_hs.delete();
    sp_idle.delete();
    tx_cycles.delete();
    hs_cycles.delete();
    rs_cycles.delete();
    be_cycles.delete();
    idle_rise_cycles.delete();
    irq_rise_cycles.delete();
    tx_fall_cycles.delete();
    mode_cycles.delete();
    mode_values.delete();
    can_tx_dominant_clocks = 0;
  endtask

  task automatic node_set_idle(input bit level, input bit enable);
    @(negedge clk);
    node_idle_bit = level;
    node_idle_enable = enable;
    tx_bit = level;
    tx_enable = enable;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenario bookkeeping
  // ---------------------------------------------------------------------------------------------
  int unsigned cases;
  int unsigned errors;
  int unsigned scenarios;
  string scenario;
  int unsigned scenario_checks;
  int unsigned scenario_errors;
  int unsigned scenario_model_errors;

  task automatic begin_scenario(input string name);
    scenario = name;
    scenarios++;
    scenario_checks = 0;
    scenario_errors = 0;
    scenario_model_errors = u_model.errors;
    u_model.set_scenario(name);
    $display("SCENARIO %0d %s: start at %0t ns", scenarios, name, $realtime);
  endtask

  task automatic end_scenario();
    $display("SCENARIO %0d %s: %0d checks, %0d errors, %0d model errors", scenarios, scenario,
             scenario_checks, scenario_errors, u_model.errors - scenario_model_errors);
  endtask

  task automatic check(input bit condition, input string what);
    cases++;
    scenario_checks++;
    if (!condition) begin
      errors++;
      scenario_errors++;
      $display("ERROR t=%0t ns scenario=%s: %s", $realtime, scenario, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  int cur_prescaler;
  int cur_n;
  int cur_sp;
  int cur_sjwp;

  task automatic set_current_timing(input int prescaler, input int prop, input int ps1,
                                    input int ps2, input int sjw);
    cur_prescaler = prescaler;
    cur_n = (1 + prop + ps1 + ps2) * prescaler;
    cur_sp = (1 + prop + ps1) * prescaler;
    cur_sjwp = sjw * prescaler;
    u_remote.set_bit_time_ns(real'(cur_n * CLK_NS));
  endtask

  task automatic apply_reset(input int clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
    // the block is back on its parameter timing; the remote keeps its own bit rate
    cur_prescaler = DEFAULT_PRESCALER;
    cur_n = (1 + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1 + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;
    cur_sp = (1 + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1) * DEFAULT_PRESCALER;
    cur_sjwp = DEFAULT_SJW * DEFAULT_PRESCALER;
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic expect_reg(input logic [6:0] addr, input logic [7:0] expected,
                            input logic [7:0] mask, input string what);
    logic [7:0] value;
    u_harness.read_reg(addr, value);
    check((value & mask) == (expected & mask), $sformatf(
          "%s: register 0x%02h expected 0x%02h (mask 0x%02h) got 0x%02h",
          what,
          addr,
          expected,
          mask,
          value
          ));
  endtask

  task automatic write_shadow(input int prescaler, input int prop, input int ps1, input int ps2,
                              input int sjw);
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, 5, {
                        24'h0, 8'(sjw), 8'(ps2), 8'(ps1), 8'(prop), 8'(prescaler)});
  endtask

  task automatic clear_flags();
    u_harness.spi_write(ADDR_FLAGS, 1, {56'h0, ALL_FLAGS});
  endtask

  // Polls STATUS until the shadow set is no longer pending
  task automatic wait_not_pending(output bit done);
    logic [7:0] status;
    done = 1'b0;
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      u_harness.read_reg(ADDR_STATUS, status);
      if ((status & BIT_PENDING) == 0) begin
        done = 1'b1;
        break;
      end
      wait_clocks(40);
    end
  endtask

  task automatic wait_bus_idle();
    int waited;
    waited = 0;
    while (!u_harness.bus_idle && (waited < 200000)) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Writes a timing set at an idle bus, waits for its commit and checks the active registers
  task automatic configure(input int prescaler, input int prop, input int ps1, input int ps2,
                           input int sjw);
    bit done;
    logic [63:0] data;
    wait_bus_idle();
    write_shadow(prescaler, prop, ps1, ps2, sjw);
    wait_not_pending(done);
    check(done, "configuration commits at an idle bus");
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'(sjw), 8'(ps2), 8'(ps1), 8'(prop), 8'(prescaler)}, $sformatf(
          "active set after commit: 0x%010h", data[39:0]));
    set_current_timing(prescaler, prop, ps1, ps2, sjw);
  endtask

  // Starts a bus sequence at a known clock phase: offset_ns after a falling clock edge
  task automatic start_at(input int offset_ns, output longint start_cycle);
    @(negedge clk);
    start_cycle = cycle;
    if (offset_ns > 0) #(offset_ns * 1ns);
  endtask

  task automatic remote_clocks(input logic level, input int clocks);
    u_remote.drive_level(level, clocks * CLK_NS);
  endtask

  function automatic int count_cycles_in(ref longint log[$], input longint first,
                                         input longint last);
    int count;
    count = 0;
    foreach (log[index]) if ((log[index] >= first) && (log[index] <= last)) count++;
    return count;
  endfunction

  function automatic longint first_after(ref longint log[$], input longint after);
    foreach (log[index]) if (log[index] > after) return log[index];
    return -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------
  task automatic scenario_reset_values();
    logic [63:0] data;
    logic [ 7:0] expected;
    logic [ 7:0] value;
    begin_scenario("random initial state, reset values, every output known");
    check(!$isunknown(
          {
            u_harness.can_tx,
            u_harness.tx_point,
            u_harness.sample_point,
            u_harness.sampled_bit,
            u_harness.bit_error,
            u_harness.hard_sync,
            u_harness.resync,
            u_harness.bus_idle,
            u_harness.hs_enabled,
            u_harness.irq,
            u_harness.spi_miso,
            u_harness.spi_miso_oe
          }
          ), "outputs known after reset");
    check(
        u_harness.can_tx && u_harness.sampled_bit && !u_harness.bit_error && !u_harness.hard_sync && !u_harness.resync && !u_harness.bus_idle &&
          !u_harness.hs_enabled && !u_harness.irq && !u_harness.spi_miso && !u_harness.spi_miso_oe,
        "output levels after reset");
    u_harness.read_reg(ADDR_STATUS, value);
    check((value & STATUS_FIXED_MASK) == STATUS_RESET_VALUE, $sformatf(
          "STATUS after reset 0x%02h", value));
    for (int base = 0; base < 128; base += SPI_MAX) begin
      u_harness.spi_read(7'(base), SPI_MAX, data);
      for (int index = 0; index < SPI_MAX; index++) begin
        case (7'(base + index))
          ADDR_ID: expected = ID_VALUE;
          ADDR_VERSION: expected = VERSION_VALUE;
          ADDR_SHADOW_PRESCALER, ADDR_ACTIVE_PRESCALER: expected = 8'(DEFAULT_PRESCALER);
          ADDR_SHADOW_PROP_SEG, ADDR_ACTIVE_PROP_SEG: expected = 8'(DEFAULT_PROP_SEG);
          ADDR_SHADOW_PHASE_SEG1, ADDR_ACTIVE_PHASE_SEG1: expected = 8'(DEFAULT_PHASE_SEG1);
          ADDR_SHADOW_PHASE_SEG2, ADDR_ACTIVE_PHASE_SEG2: expected = 8'(DEFAULT_PHASE_SEG2);
          ADDR_SHADOW_SJW, ADDR_ACTIVE_SJW: expected = 8'(DEFAULT_SJW);
          default: expected = 8'h00;
        endcase
        if (7'(base + index) != ADDR_STATUS) begin
          check(data[8*index+:8] == expected, $sformatf(
                "reset value of 0x%02h expected 0x%02h got 0x%02h",
                base + index,
                expected,
                data[8*index+:8]
                ));
        end
      end
    end
    end_scenario();
  endtask

  task automatic scenario_integration();
    longint release_cycle;
    begin_scenario("integration after reset: hard sync enabled at 10, bus idle at 11 samples");
    clear_logs();
    @(negedge clk);
    rst_n = 1'b0;
    wait_clocks(RESET_CLOCKS);
    release_cycle = cycle;
    rst_n = 1'b1;
    wait_clocks(13 * cur_n);
    check(tx_cycles.size() > 0 && tx_cycles[0] == release_cycle + 1, $sformatf(
          "first o_tx_point one clock after the first clock after reset (%0d, release %0d)",
          tx_cycles.size() ? tx_cycles[0] : -1,
          release_cycle
          ));
    check(sp_cycles.size() >= 12, "sample points after reset");
    if (sp_cycles.size() >= 12) begin
      check(sp_cycles[0] == release_cycle + 1 + cur_sp, $sformatf(
            "first sample point at SP + 1 after the bit start (%0d)", sp_cycles[0] - release_cycle
            ));
      for (int index = 0; index < 12; index++) begin
        check(sp_hs[index] == (index + 1 >= HS_ENABLE_BITS), $sformatf(
              "o_hs_enabled at sample point %0d is %b", index + 1, sp_hs[index]));
        check(sp_idle[index] == (index + 1 >= BUS_IDLE_BITS), $sformatf(
              "o_bus_idle at sample point %0d is %b", index + 1, sp_idle[index]));
        if (index > 0) begin
          check(sp_cycles[index] - sp_cycles[index-1] == cur_n, "sample points one bit apart");
        end
      end
    end
    for (int index = 1; index < tx_cycles.size(); index++) begin
      check(tx_cycles[index] - tx_cycles[index-1] == cur_n, "transmit points one bit apart");
    end
    check(hs_cycles.size() == 0 && rs_cycles.size() == 0, "no synchronization on an idle bus");
    end_scenario();
  endtask

  // Start of frame on an idle bus: receive latency S + P to the edge clock, one clock to the
  // hard-sync strobe, and the sample point SP clocks after the edge clock
  task automatic scenario_latency();
    longint start_cycle;
    longint edge_cycle;
    begin_scenario("receive latency S + P and sample point SP after the edge clock");
    for (int offset = 1; offset <= 11; offset += 5) begin
      wait_bus_idle();
      clear_logs();
      start_at(offset, start_cycle);
      remote_clocks(DOMINANT, cur_n);
      remote_clocks(RECESSIVE, 14 * cur_n);
      // first sampling edge is start_cycle + 1; the edge clock starts S + P edges later
      edge_cycle = start_cycle + 1 + SYNC_STAGES + cur_prescaler;
      check(hs_cycles.size() == 1 && hs_cycles[0] == edge_cycle + 1, $sformatf(
            "o_hard_sync one clock after the edge clock (offset %0d ns): got %0d expected %0d",
            offset,
            hs_cycles.size() ? hs_cycles[0] - start_cycle : -1,
            edge_cycle + 1 - start_cycle
            ));
      check(first_after(sp_cycles, edge_cycle) == edge_cycle + cur_sp + 1, $sformatf(
            "o_sample_point SP + 1 after the edge clock: got %0d",
            first_after(
                sp_cycles, edge_cycle
            ) - edge_cycle
            ));
      check(sp_values.size() > 0 && sp_values[0] == DOMINANT, "start of frame sampled dominant");
    end
    end_scenario();
  endtask

  // One resynchronizing edge with phase error e (in clocks) two bits after a start of frame
  task automatic phase_case(input int phase_error, input logic [15:0] max_expected);
    longint start_cycle;
    longint hs_cycle;
    longint rs_cycle;
    longint edge_cycle;
    longint expected_sp;
    longint expected_tx;
    logic [15:0] last_value;
    logic [15:0] max_value;
    logic [15:0] limited_before;
    logic [15:0] limited_after;
    logic [7:0] flags;
    bit limited;
    int edge_pos;
    u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, limited_before);
    clear_flags();
    wait_bus_idle();
    clear_logs();
    limited = (phase_error > cur_sjwp) || (-phase_error > cur_sjwp);
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(RECESSIVE, cur_n + phase_error);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(RECESSIVE, 13 * cur_n);
    check(hs_cycles.size() == 1, $sformatf(
          "e=%0d: one hard sync (start of frame), got %0d", phase_error, hs_cycles.size()));
    check(rs_cycles.size() == 1, $sformatf(
          "e=%0d: one resync, got %0d", phase_error, rs_cycles.size()));
    if ((hs_cycles.size() == 1) && (rs_cycles.size() == 1)) begin
      hs_cycle   = hs_cycles[0];
      rs_cycle   = rs_cycles[0];
      edge_cycle = rs_cycle - 1;
      check(rs_cycle - hs_cycle == 2 * cur_n + phase_error, $sformatf(
            "e=%0d: edge %0d clocks after the start of frame", phase_error, rs_cycle - hs_cycle));
      if (phase_error >= 0) begin
        edge_pos = phase_error;
        expected_sp = limited ? edge_cycle + cur_sp - edge_pos + cur_sjwp + 1 :
            edge_cycle + cur_sp + 1;
        expected_tx = -1;
      end else begin
        edge_pos = cur_n + phase_error;
        expected_tx = limited ? edge_cycle + (cur_n - edge_pos) - cur_sjwp + 1 : edge_cycle + 1;
        expected_sp = expected_tx + cur_sp;
        check(first_after(tx_cycles, edge_cycle - 1) == expected_tx, $sformatf(
              "e=%0d: next o_tx_point %0d clocks after the edge clock, expected %0d",
              phase_error,
              first_after(
                  tx_cycles, edge_cycle - 1
              ) - edge_cycle,
              expected_tx - edge_cycle
              ));
      end
      check(first_after(sp_cycles, edge_cycle) == expected_sp, $sformatf(
            "e=%0d: next o_sample_point %0d clocks after the edge clock, expected %0d",
            phase_error,
            first_after(
                sp_cycles, edge_cycle
            ) - edge_cycle,
            expected_sp - edge_cycle
            ));
    end
    u_harness.read_reg16(ADDR_PHASE_ERROR_LAST_LO, last_value);
    check($signed(last_value) == phase_error, $sformatf(
          "PHASE_ERROR_LAST expected %0d got %0d", phase_error, $signed(last_value)));
    u_harness.read_reg16(ADDR_PHASE_ERROR_MAX_LO, max_value);
    check(max_value == max_expected, $sformatf(
          "PHASE_ERROR_MAX expected %0d got %0d", max_expected, max_value));
    u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, limited_after);
    check(limited_after == limited_before + 16'(limited), $sformatf(
          "e=%0d: RESYNC_LIMITED_COUNT %0d -> %0d", phase_error, limited_before, limited_after));
    u_harness.read_reg(ADDR_FLAGS, flags);
    check(flags[FLAG_RESYNC_LIMITED] == limited, $sformatf(
          "e=%0d: FLAGS.RESYNC_LIMITED %b", phase_error, flags[FLAG_RESYNC_LIMITED]));
  endtask

  task automatic scenario_sjw();
    int errors_list[$];
    int magnitude;
    int max_seen;
    begin_scenario("phase error one clock and one quantum around SJW, both signs");
    // PHASE_SEG2 of 6 quanta leaves room for early edges beyond SJW = 3 quanta
    configure(5, 6, 5, 6, 3);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    errors_list = '{
        cur_sjwp - 1,
        cur_sjwp,
        cur_sjwp + 1,
        cur_sjwp - cur_prescaler,
        cur_sjwp + cur_prescaler,
        -(cur_sjwp - 1),
        -cur_sjwp,
        -(cur_sjwp + 1),
        -(cur_sjwp - cur_prescaler),
        -(cur_sjwp + cur_prescaler),
        1,
        -1
    };
    max_seen = 0;
    foreach (errors_list[index]) begin
      magnitude = (errors_list[index] < 0) ? -errors_list[index] : errors_list[index];
      if (magnitude > max_seen) max_seen = magnitude;
      phase_case(errors_list[index], 16'(max_seen));
    end
    end_scenario();
  endtask

  task automatic scenario_phase_seg2();
    int errors_list[$];
    logic [15:0] max_value;
    begin_scenario("edges inside PHASE_SEG2 and in the sample clock, default timing");
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    // first clock of PHASE_SEG2, its middle, the last clock of the bit; then the sample clock
    errors_list = '{-(cur_n - cur_sp - 1), -5, -1, cur_sp, cur_sp - 1};
    foreach (errors_list[index]) begin
      u_harness.read_reg16(ADDR_PHASE_ERROR_MAX_LO, max_value);
      if ((errors_list[index] > 0) && (errors_list[index] > max_value)) begin
        max_value = 16'(errors_list[index]);
      end
      if ((errors_list[index] < 0) && (-errors_list[index] > max_value)) begin
        max_value = 16'(-errors_list[index]);
      end
      phase_case(errors_list[index], max_value);
    end
    end_scenario();
  endtask

  // Extreme legal sets: longest segments at P = 1, the shortest bit, and P = 255
  task automatic scenario_extreme_timing();
    longint start_cycle;
    begin_scenario("extreme legal timing sets: SJW limits, filter length, sample point");
    configure(1, 32, 16, 16, 16);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    phase_case(cur_sjwp, 16'(cur_sjwp));
    phase_case(cur_sjwp + 1, 16'(cur_sjwp + 1));
    phase_case(-(cur_n - cur_sp - 1), 16'(cur_sjwp + 1));
    configure(1, 1, 1, 2, 1);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    phase_case(1, 16'd1);
    phase_case(2, 16'd2);
    phase_case(-1, 16'd2);
    configure(255, 1, 1, 2, 1);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    phase_case(cur_sjwp, 16'(cur_sjwp));
    phase_case(cur_sjwp + 1, 16'(cur_sjwp + 1));
    phase_case(-cur_sjwp, 16'(cur_sjwp + 1));
    phase_case(-(cur_sjwp + 1), 16'(cur_sjwp + 1));
    // A dominant pulse of P clocks is removed, one of P + 1 clocks is a start of frame
    wait_bus_idle();
    clear_logs();
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, cur_prescaler);
    remote_clocks(RECESSIVE, 2 * cur_n);
    check(hs_cycles.size() == 0, "a pulse of P = 255 samples is filtered out");
    clear_logs();
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, cur_prescaler + 1);
    remote_clocks(RECESSIVE, 2 * cur_n);
    check(
        hs_cycles.size() == 1 && hs_cycles[0] == start_cycle + 1 + SYNC_STAGES + cur_prescaler + 1,
        "a pulse of P + 1 samples passes with the latency S + P");
    wait_clocks(12 * cur_n);
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    end_scenario();
  endtask

  // Saturation of the counters, on a bit of 7 clocks
  task automatic scenario_saturation();
    logic [15:0] value;
    bit done;
    longint start_cycle;
    int limited_start;
    begin_scenario("counter saturation: bit errors, limited resyncs, refused sets");
    configure(1, 2, 2, 2, 1);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    // The node sends recessive bits onto a dominant bus: one bit error per bit. First, clearing
    // writes land on clocks with events: the event wins over W1C, CLEAR_COUNTERS over the event
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h01);
    node_set_idle(RECESSIVE, 1'b1);
    fork
      remote_clocks(DOMINANT, 4000 * cur_n);
      begin
        wait_clocks(20 * cur_n);
        for (int attempt = 0; attempt < 40; attempt++) begin
          // a varying phase against the bit grid of 7 clocks
          wait_clocks(attempt % (2 * cur_n));
          clear_flags();
          u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
          u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
          check(value < 16'd40, $sformatf("BIT_ERROR_COUNT after CLEAR_COUNTERS: %0d", value));
        end
      end
    join
    // the model checks FLAGS and o_irq in those clocks; here only that they happened
    check(u_model.w1c_with_event > 0, "a FLAGS write met a flag event in its clock");
    check(u_model.clear_with_event > 0, "CLEAR_COUNTERS met a counter event in its clock");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h00);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    start_at(3, start_cycle);
    fork
      remote_clocks(DOMINANT, (COUNT16_LIMIT + 40) * cur_n);
    join
    node_set_idle(RECESSIVE, 1'b0);
    remote_clocks(RECESSIVE, 20 * cur_n);
    u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
    check(value == 16'hFFFF, $sformatf("BIT_ERROR_COUNT saturates: 0x%04h", value));
    // Edges two clocks late on every period: each is a limited resync until the error moves past
    // the sample point; a long dominant pulse now and then keeps hard sync disabled
    limited_start = int'(u_model.model_limited);
    while ((int'(u_model.model_limited) - limited_start < COUNT16_LIMIT + 40) &&
           (cycle < WATCHDOG_CYCLES - 400_000)) begin
      for (int period = 0; period < 8; period++) begin
        remote_clocks(DOMINANT, 2);
        remote_clocks(RECESSIVE, cur_n);
      end
      remote_clocks(DOMINANT, cur_n + 2);
      remote_clocks(RECESSIVE, cur_n);
    end
    remote_clocks(RECESSIVE, 20 * cur_n);
    u_harness.read_reg16(ADDR_RESYNC_LIMITED_COUNT_LO, value);
    check(value == 16'hFFFF, $sformatf("RESYNC_LIMITED_COUNT saturates: 0x%04h", value));
    u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
    check(value == 16'hFFFF, "BIT_ERROR_COUNT stays saturated");
    // Refused sets, each at its own idle bit end
    for (int attempt = 0; attempt < COUNT8_LIMIT + 3; attempt++) begin
      write_shadow(1, 2, 2, 2, 3);
      wait_clocks(14 * cur_n);
    end
    wait_not_pending(done);
    expect_reg(ADDR_CONFIG_REFUSED_COUNT, 8'hFF, 8'hFF, "CONFIG_REFUSED_COUNT saturates");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
    check(value == 16'h0000, "CLEAR_COUNTERS clears BIT_ERROR_COUNT");
    expect_reg(ADDR_CONFIG_REFUSED_COUNT, 8'h00, 8'hFF, "CLEAR_COUNTERS clears the refused count");
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    end_scenario();
  endtask

  // A start of frame after a frame's last dominant bit and a run of recessive bits
  task automatic intermission_case(input int recessive_bits, input int edge_pos,
                                   input bit expect_hard_sync);
    longint start_cycle;
    longint edge_cycle;
    bit frame[$];
    int frame_bits;
    wait_bus_idle();
    clear_logs();
    frame.delete();
    u_remote.append_stuffed(frame, 8);
    frame.push_back(DOMINANT);
    frame_bits = frame.size();
    start_at(3, start_cycle);
    u_remote.drive_bits(frame, 0.0);
    remote_clocks(RECESSIVE, recessive_bits * cur_n + edge_pos);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(RECESSIVE, 13 * cur_n);
    if (expect_hard_sync) begin
      check(hs_cycles.size() == 2, $sformatf(
            "%0d recessive bits, edge at %0d: hard sync expected (got %0d hard syncs)",
            recessive_bits,
            edge_pos,
            hs_cycles.size()
            ));
      if (hs_cycles.size() == 2) begin
        edge_cycle = hs_cycles[1] - 1;
        check(edge_cycle - (hs_cycles[0] - 1) == (frame_bits + recessive_bits) * cur_n + edge_pos,
              "hard sync in the expected bit");
        check(count_cycles_in(rs_cycles, edge_cycle, edge_cycle + 1) == 0,
              "no o_resync with the hard sync");
        check(first_after(sp_cycles, edge_cycle) == edge_cycle + cur_sp + 1,
              "sample point SP after the hard-sync edge");
        if (edge_pos > cur_sp) begin
          check(first_after(tx_cycles, edge_cycle) == edge_cycle + 1,
                "hard sync after the sample point starts a bit with a transmit point");
        end else begin
          check(count_cycles_in(tx_cycles, edge_cycle + 1, edge_cycle + cur_n - 1) == 0,
                "hard sync before the sample point restarts the bit without a transmit point");
        end
      end
    end else begin
      check(hs_cycles.size() == 1, $sformatf(
            "%0d recessive bits, edge at %0d: no hard sync expected (got %0d)",
            recessive_bits,
            edge_pos,
            hs_cycles.size()
            ));
      check(rs_cycles.size() >= 1, "the edge resynchronizes instead");
    end
  endtask

  task automatic scenario_intermission();
    begin_scenario("hard sync in the third intermission bit, and not before 10 recessive bits");
    intermission_case(10, 30, 1'b1);
    intermission_case(10, cur_sp + 5, 1'b1);
    intermission_case(10, 1, 1'b1);
    intermission_case(9, cur_sp + 5, 1'b1);
    intermission_case(9, 30, 1'b0);
    intermission_case(8, cur_sp + 5, 1'b0);
    end_scenario();
  endtask

  task automatic scenario_config_mid_frame();
    bit frame[$];
    logic [7:0] status;
    logic [63:0] data;
    longint idle_cycle;
    longint commit_cycle;
    longint start_cycle;
    begin_scenario("configuration write in the middle of a frame");
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    clear_flags();
    wait_bus_idle();
    clear_logs();
    frame.delete();
    u_remote.append_frame(frame, 90, 3);
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(30 * cur_n);
        write_shadow(4, 7, 5, 3, 2);
        u_harness.read_reg(ADDR_STATUS, status);
        check((status & (BIT_PENDING | BIT_VALID)) == (BIT_PENDING | BIT_VALID), $sformatf(
              "STATUS pending and valid during the frame: 0x%02h", status));
        u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
        check(data[39:0] == {8'd3, 8'd3, 8'd4, 8'd8, 8'd5}, "active set unchanged mid-frame");
        u_harness.spi_read(ADDR_SHADOW_PRESCALER, 5, data);
        check(data[39:0] == {8'd2, 8'd3, 8'd5, 8'd7, 8'd4}, "shadow set holds the write");
      end
    join
    // No SPI traffic around the commit, so that it lands on the first idle bit end
    wait_clocks(13 * cur_n);
    u_harness.read_reg(ADDR_STATUS, status);
    check(!status[STATUS_SHADOW_PENDING], "pending clears after the frame and 11 idle bits");
    check(idle_rise_cycles.size() == 1, "bus idle rises once after the frame");
    if (idle_rise_cycles.size() == 1) begin
      idle_cycle   = idle_rise_cycles[0];
      // bus idle is valid from the clock after the sample clock; the bit ends N - 1 - SP later
      commit_cycle = idle_cycle - 1 + (cur_n - 1 - cur_sp);
      check(count_cycles_in(tx_cycles, commit_cycle + 2, commit_cycle + 2) == 1,
            "first bit of the new timing starts right after the commit bit end");
      check(count_cycles_in(tx_cycles, commit_cycle + 2 - cur_n, commit_cycle + 2 - cur_n) == 1,
            "old bit length up to the commit");
      check(count_cycles_in(tx_cycles, commit_cycle + 2 + 64, commit_cycle + 2 + 64) == 1,
            "new bit length of 64 clocks after the commit");
      check(count_cycles_in(tx_cycles, commit_cycle + 3, commit_cycle + 2 + 63) == 0,
            "no transmit point inside the first new bit");
    end
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'd2, 8'd3, 8'd5, 8'd7, 8'd4}, "active set after the commit");
    expect_reg(ADDR_FLAGS, 8'h10, 8'h18, "CONFIG_COMMITTED set, CONFIG_REFUSED clear");
    set_current_timing(4, 7, 5, 3, 2);
    // A frame at the new rate: the sample point is the new SP after the hard sync
    wait_bus_idle();
    clear_logs();
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(RECESSIVE, 13 * cur_n);
    check(hs_cycles.size() == 1 && first_after(sp_cycles, hs_cycles[0] - 1) == hs_cycles[0] + 52,
          "new sample point 52 clocks after the edge clock");
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    end_scenario();
  endtask

  // Same frame, same phase: sample points and values with and without glitches
  task automatic scenario_glitches();
    bit frame[$];
    longint start_cycle;
    longint ref_sp[$];
    bit ref_values[$];
    int ref_hs;
    int ref_rs;
    int bit_ns;
    int glitches;
    int width_ns;
    int low_ns;
    int high_ns;
    int edge_before;
    int edge_after;
    begin_scenario("glitches shorter than one quantum, one quantum away from edges");
    bit_ns = cur_n * CLK_NS;
    frame.delete();
    u_remote.append_level(frame, RECESSIVE, 3);
    u_remote.append_frame(frame, 40, 3);
    glitches = 0;
    for (int run = 0; run <= GLITCH_RUNS; run++) begin
      wait_bus_idle();
      wait_clocks(5 * cur_n);
      clear_logs();
      start_at(7, start_cycle);
      if (run > 0) begin
        for (int index = 0; index < frame.size(); index++) begin
          // an edge at the start of this bit or of the next one narrows the room
          edge_before = (index > 0) && (frame[index] != frame[index-1]);
          edge_after = (index + 1 < frame.size()) && (frame[index+1] != frame[index]);
          width_ns = int'($urandom_range(GLITCH_MAX_WIDTH_NS, GLITCH_MIN_WIDTH_NS));
          low_ns = index * bit_ns + (edge_before ? (cur_prescaler + 1) * CLK_NS : CLK_NS);
          high_ns = (index + 1) * bit_ns - width_ns - (edge_after ? cur_prescaler * CLK_NS :
              CLK_NS);
          u_noise.pulse(int'($urandom_range(high_ns, low_ns)), width_ns);
          glitches++;
        end
      end
      u_remote.drive_bits(frame, 0.0);
      wait_clocks(2 * cur_n);
      // Before the start of frame the sample points follow the free-running bit grid
      while ((sp_cycles.size() > 0) && (hs_cycles.size() > 0) &&
             (sp_cycles[0] < hs_cycles[0])) begin
        void'(sp_cycles.pop_front());
        void'(sp_values.pop_front());
      end
      if (run == 0) begin
        ref_sp = sp_cycles;
        foreach (ref_sp[index]) ref_sp[index] -= start_cycle;
        ref_values = sp_values;
        ref_hs = hs_cycles.size();
        ref_rs = rs_cycles.size();
      end else begin
        check(
            sp_cycles.size() == ref_sp.size(), $sformatf(
            "run %0d: %0d sample points, %0d without glitches", run, sp_cycles.size(), ref_sp.size()
            ));
        for (int index = 0; index < sp_cycles.size() && index < ref_sp.size(); index++) begin
          check(sp_cycles[index] - start_cycle == ref_sp[index], $sformatf(
                "run %0d: sample point %0d moved by %0d clocks",
                run,
                index,
                sp_cycles[index] - start_cycle - ref_sp[index]
                ));
          check(sp_values[index] == ref_values[index], $sformatf(
                "run %0d: sampled bit %0d changed", run, index));
        end
        check(hs_cycles.size() == ref_hs && rs_cycles.size() == ref_rs,
              "same synchronizations as without glitches");
      end
    end
    $display("SCENARIO %0d: %0d glitches injected", scenarios, glitches);
    end_scenario();
  endtask

  // A glitch a clocks after the start-of-frame edge, g clocks wide; or one just before the edge
  task automatic adjacent_case(input int start_offset_clocks, input int width_clocks,
                               input int expected_shift, input longint ref_hs,
                               input longint ref_sp);
    longint start_cycle;
    longint first_sp;
    wait_bus_idle();
    wait_clocks(5 * cur_n);
    clear_logs();
    start_at(7, start_cycle);
    if (start_offset_clocks >= 0) begin
      u_noise.pulse(start_offset_clocks * CLK_NS, width_clocks * CLK_NS);
      remote_clocks(DOMINANT, cur_n);
    end else begin
      // glitch ending -start_offset_clocks clocks before the edge
      u_noise.pulse(0, width_clocks * CLK_NS);
      remote_clocks(RECESSIVE, width_clocks - start_offset_clocks);
      remote_clocks(DOMINANT, cur_n);
    end
    remote_clocks(RECESSIVE, 13 * cur_n);
    if (start_offset_clocks < 0) begin
      start_cycle = start_cycle + width_clocks - start_offset_clocks;
    end
    first_sp = (hs_cycles.size() > 0) ? first_after(sp_cycles, hs_cycles[0]) : -1;
    check(hs_cycles.size() == 1 && hs_cycles[0] - start_cycle - ref_hs == expected_shift, $sformatf(
          "glitch at %0d for %0d clocks: hard sync moved %0d, expected %0d",
          start_offset_clocks,
          width_clocks,
          hs_cycles.size() ? hs_cycles[0] - start_cycle - ref_hs : -999,
          expected_shift
          ));
    check(first_sp > 0 && first_sp - start_cycle - ref_sp == expected_shift, $sformatf(
          "glitch at %0d for %0d clocks: sample point moved %0d, expected %0d",
          start_offset_clocks,
          width_clocks,
          first_sp - start_cycle - ref_sp,
          expected_shift
          ));
    if ((start_offset_clocks >= 0) && (start_offset_clocks + width_clocks <= cur_prescaler)) begin
      check(first_sp > 0 && first_sp - start_cycle - ref_sp <= cur_prescaler,
            "a glitch within one quantum of the edge moves it by at most one quantum");
    end
  endtask

  task automatic scenario_adjacent_glitch();
    longint start_cycle;
    longint ref_hs;
    longint ref_sp;
    begin_scenario("glitch adjacent to an edge against the stated limit a + g");
    wait_bus_idle();
    clear_logs();
    start_at(7, start_cycle);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(RECESSIVE, 13 * cur_n);
    ref_hs = hs_cycles[0] - start_cycle;
    ref_sp = first_after(sp_cycles, hs_cycles[0]) - start_cycle;
    adjacent_case(1, 2, 3, ref_hs, ref_sp);
    adjacent_case(2, 3, 5, ref_hs, ref_sp);
    adjacent_case(4, 1, 5, ref_hs, ref_sp);
    adjacent_case(1, 1, 2, ref_hs, ref_sp);
    // starting a = P clocks after the edge: the count still restarts, the edge moves a + g
    adjacent_case(cur_prescaler, 4, cur_prescaler + 4, ref_hs, ref_sp);
    // starting P + 1 clocks after: the edge has passed the filter
    adjacent_case(cur_prescaler + 1, 4, 0, ref_hs, ref_sp);
    adjacent_case(cur_prescaler + 3, cur_prescaler - 1, 0, ref_hs, ref_sp);
    // a glitch just before the edge, one and two samples of the old level between them
    adjacent_case(-1, 4, 0, ref_hs, ref_sp);
    adjacent_case(-2, cur_prescaler - 1, 0, ref_hs, ref_sp);
    end_scenario();
  endtask

  task automatic scenario_bus_timeout();
    logic [7:0] status;
    longint start_cycle;
    begin_scenario("bus dominant timeout: D clocks nothing, D + 1 clocks flag, level and IRQ");
    clear_flags();
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h02);
    wait_bus_idle();
    clear_logs();
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, DOM_TIMEOUT);
    remote_clocks(RECESSIVE, 13 * cur_n);
    expect_reg(ADDR_FLAGS, 8'h00, 8'h02, "exactly D dominant clocks raise nothing");
    check(!u_harness.irq && irq_rise_cycles.size() == 0, "no IRQ after D dominant clocks");
    wait_bus_idle();
    clear_logs();
    fork
      begin
        start_at(3, start_cycle);
        remote_clocks(DOMINANT, DOM_TIMEOUT + 1);
        remote_clocks(RECESSIVE, 13 * cur_n);
      end
    join
    expect_reg(ADDR_FLAGS, 8'h02, 8'h02, "D + 1 dominant clocks set BUS_DOM_TIMEOUT");
    // rx_level is dominant from start + 1 + S + P; the level and its set strobe rise after its
    // (D + 1)-th clock, the flag and o_irq one clock later
    check(
        irq_rise_cycles.size() == 1 &&
          irq_rise_cycles[0] == start_cycle + 1 + SYNC_STAGES + cur_prescaler + DOM_TIMEOUT + 2,
        $sformatf(
        "o_irq rises %0d clocks after the bus edge",
        irq_rise_cycles.size() ? irq_rise_cycles[0] - start_cycle : -1
        ));
    wait_bus_idle();
    fork
      begin
        start_at(3, start_cycle);
        remote_clocks(DOMINANT, DOM_TIMEOUT + 400);
        remote_clocks(RECESSIVE, 13 * cur_n);
      end
      begin
        wait_clocks(DOM_TIMEOUT + 100);
        u_harness.read_reg(ADDR_STATUS, status);
        check(status[STATUS_BUS_DOM_TIMEOUT], "STATUS.BUS_DOM_TIMEOUT while dominant");
      end
    join
    u_harness.read_reg(ADDR_STATUS, status);
    check(!status[STATUS_BUS_DOM_TIMEOUT], "STATUS.BUS_DOM_TIMEOUT ends with the dominant level");
    check(u_harness.irq, "o_irq held by the sticky flag");
    clear_flags();
    wait_clocks(4);
    check(!u_harness.irq, "o_irq low after the flag is cleared");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h00);
    end_scenario();
  endtask

  task automatic scenario_tx_timeout();
    logic [7:0] status;
    int longest_run;
    int run_length;
    begin_scenario("transmit dominant timeout: release at D + 1 clocks, and its end");
    clear_flags();
    wait_bus_idle();
    clear_logs();
    node_set_idle(DOMINANT, 1'b1);
    longest_run = 0;
    run_length  = 0;
    repeat (DOM_TIMEOUT + 10 * cur_n) begin
      @(negedge clk);
      if (u_harness.can_tx == DOMINANT) run_length++;
      else run_length = 0;
      if (run_length > longest_run) longest_run = run_length;
    end
    check(longest_run == DOM_TIMEOUT + 1, $sformatf(
          "o_can_tx dominant for %0d clocks, expected D + 1 = %0d", longest_run, DOM_TIMEOUT + 1));
    check(u_harness.can_tx == RECESSIVE,
          "o_can_tx released while the node still sends dominant bits");
    u_harness.read_reg(ADDR_STATUS, status);
    check(status[STATUS_TX_DOM_RELEASE], "STATUS.TX_DOM_RELEASE while released");
    expect_reg(ADDR_FLAGS, 8'h04, 8'h04, "FLAGS.TX_DOM_TIMEOUT set");
    // One recessive bit ends the release at its transmit point; then dominant drives again
    // Just after a sample point the node has presented another dominant bit for the next
    // transmit point; the recessive bit comes one bit later
    @(negedge clk);
    while (!u_harness.sample_point) @(negedge clk);
    @(negedge clk);
    clear_logs();
    node_bits = '{RECESSIVE, DOMINANT, DOMINANT};
    node_idle_bit = RECESSIVE;
    node_idle_enable = 1'b0;
    wait_clocks(5 * cur_n);
    check(tx_fall_cycles.size() == 1, $sformatf(
          "o_can_tx goes dominant once after the release (%0d)", tx_fall_cycles.size()));
    check(tx_cycles.size() >= 3, "transmit points after the release");
    if ((tx_fall_cycles.size() == 1) && (tx_cycles.size() >= 3)) begin
      // the pending dominant bit, then the recessive bit ending the release, then dominant
      check(tx_fall_cycles[0] == tx_cycles[2] + 1, $sformatf(
            "dominant again from the transmit point after the recessive bit (%0d, %0d)",
            tx_fall_cycles[0],
            tx_cycles[2]
            ));
    end
    u_harness.read_reg(ADDR_STATUS, status);
    check(!status[STATUS_TX_DOM_RELEASE], "release ended by a recessive bit");
    end_scenario();
  endtask

  task automatic refused_case(input int prescaler, input int prop, input int ps1, input int ps2,
                              input int sjw, input logic [7:0] refused_expected);
    bit frame[$];
    bit done;
    logic [7:0] status;
    logic [63:0] data;
    longint last_tx;
    clear_flags();
    wait_bus_idle();
    frame.delete();
    u_remote.append_frame(frame, 40, 3);
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(10 * cur_n);
        write_shadow(prescaler, prop, ps1, ps2, sjw);
        u_harness.read_reg(ADDR_STATUS, status);
        check((status & (BIT_PENDING | BIT_VALID)) == BIT_PENDING, $sformatf(
              "refused set %0d/%0d/%0d/%0d/%0d: STATUS pending, not valid: 0x%02h",
              prescaler,
              prop,
              ps1,
              ps2,
              sjw,
              status
              ));
      end
    join
    wait_not_pending(done);
    check(done, "pending clears at the commit attempt");
    expect_reg(ADDR_FLAGS, 8'h08, 8'h18, "CONFIG_REFUSED set, CONFIG_COMMITTED clear");
    expect_reg(ADDR_CONFIG_REFUSED_COUNT, refused_expected, 8'hFF, "CONFIG_REFUSED_COUNT");
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'd3, 8'd3, 8'd4, 8'd8, 8'd5}, "old active set kept");
    u_harness.spi_read(ADDR_SHADOW_PRESCALER, 5, data);
    check(data[39:0] == {8'(sjw), 8'(ps2), 8'(ps1), 8'(prop), 8'(prescaler)},
          "shadow keeps the refused values");
    clear_logs();
    wait_clocks(4 * cur_n);
    check(
        tx_cycles.size() >= 3 && tx_cycles[2] - tx_cycles[1] == cur_n &&
          tx_cycles[1] - tx_cycles[0] == cur_n,
        "old bit timing kept");
  endtask

  task automatic scenario_refused();
    begin_scenario("refused configuration under traffic");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    refused_case(5, 8, 4, 3, 4, 8'd1);
    refused_case(5, 33, 4, 3, 3, 8'd2);
    refused_case(0, 8, 4, 3, 3, 8'd3);
    refused_case(5, 8, 4, 1, 1, 8'd4);
    refused_case(5, 8, 17, 3, 3, 8'd5);
    refused_case(5, 8, 4, 3, 0, 8'd6);
    refused_case(255, 33, 16, 16, 16, 8'd7);
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    end_scenario();
  endtask

  bit traffic_on;

  task automatic background_traffic();
    bit frame[$];
    while (traffic_on) begin
      frame.delete();
      u_remote.append_frame(frame, int'($urandom_range(60, 20)), 3);
      u_remote.drive_bits(frame, real'($urandom_range(2000, 1)));
    end
  endtask

  task automatic drop_case(input logic [127:0] bits, input int num_bits, input string what,
                           inout int drops);
    logic [7:0] value;
    clear_flags();
    u_harness.spi_frame(bits, num_bits);
    drops++;
    expect_reg(ADDR_SPI_DROP_COUNT, 8'(drops), 8'hFF, {what, ": SPI_DROP_COUNT"});
    expect_reg(ADDR_FLAGS, 8'h20, 8'h20, {what, ": FLAGS.SPI_DROPPED"});
    expect_reg(ADDR_IRQ_MASK, 8'h00, 8'hFF, {what, ": IRQ_MASK unchanged"});
    u_harness.read_reg(ADDR_STATUS, value);
    check(!value[STATUS_SHADOW_PENDING], {what, ": no shadow write"});
  endtask

  task automatic scenario_bad_spi();
    int drops;
    logic [63:0] data;
    logic [127:0] bits;
    begin_scenario("truncated, empty and over-long SPI frames under traffic");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    traffic_on = 1'b1;
    fork
      background_traffic();
    join_none
    drops = 0;
    drop_case({8'h85, 8'h7F, 112'h0}, 13, "truncated write", drops);
    drop_case('0, 0, "empty frame", drops);
    drop_case({8'h85, 120'h0}, 8, "write command without data", drops);
    drop_case({8'h05, 120'h0}, 8, "read command without data", drops);
    drop_case({8'h88, {9{8'h01}}, 48'h0}, 80, "write of 9 data bytes", drops);
    drop_case({8'h00, 120'h0}, 80, "read of 9 data bytes", drops);
    drop_case({8'h03, 120'h0}, 20, "truncated read", drops);
    drop_case({8'h85, 120'h0}, 1, "one-bit frame", drops);
    drop_case({8'h85, 8'h7F, 112'h0}, 17, "write with one bit too many", drops);
    u_harness.spi_read(ADDR_SHADOW_PRESCALER, 5, data);
    check(data[39:0] == {8'd3, 8'd3, 8'd4, 8'd8, 8'd5}, "shadow unchanged by dropped frames");
    // Read-only and unmapped addresses ignore writes without dropping the frame
    u_harness.spi_write(ADDR_ID, 2, 64'hFFFF);
    u_harness.spi_write(7'h40, 1, 64'hAA);
    u_harness.spi_write(ADDR_ACTIVE_PRESCALER, 1, 64'h09);
    expect_reg(ADDR_ID, ID_VALUE, 8'hFF, "ID after a write");
    expect_reg(ADDR_VERSION, VERSION_VALUE, 8'hFF, "VERSION after a write");
    expect_reg(7'h40, 8'h00, 8'hFF, "unmapped address reads 0");
    expect_reg(ADDR_ACTIVE_PRESCALER, 8'd5, 8'hFF, "active prescaler after a write");
    expect_reg(ADDR_SPI_DROP_COUNT, 8'(drops), 8'hFF, "no drop for ignored writes");
    // Address wrap in a read burst: 0x7F then 0x00
    u_harness.spi_read(7'h7F, 2, data);
    check(data[15:0] == {ID_VALUE, 8'h00}, $sformatf(
          "read wraps from 0x7F to 0x00: 0x%04h", data[15:0]));
    // Counter saturation and CLEAR_COUNTERS
    repeat (260) u_harness.spi_frame('0, 0);
    expect_reg(ADDR_SPI_DROP_COUNT, 8'hFF, 8'hFF, "SPI_DROP_COUNT saturates");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    expect_reg(ADDR_SPI_DROP_COUNT, 8'h00, 8'hFF, "CLEAR_COUNTERS clears the drop count");
    expect_reg(ADDR_CONTROL, 8'h00, 8'hFF, "CONTROL reads 0");
    traffic_on = 1'b0;
    wait (!u_remote.driving);
    end_scenario();
  endtask

  task automatic scenario_bit_error_and_echo();
    bit frame[$];
    logic [15:0] value;
    logic [7:0] flags;
    int dominant_samples;
    longint start_cycle;
    begin_scenario("bit errors, own echo under the transmitter rule, IRQ on a flag");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    clear_flags();
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h01);
    // The node sends recessive bits while a remote frame runs: every dominant sample is an error
    wait_bus_idle();
    clear_logs();
    node_set_idle(RECESSIVE, 1'b1);
    frame.delete();
    u_remote.append_frame(frame, 30, 3);
    u_remote.drive_bits(frame, 3.0);
    wait_clocks(cur_n);
    node_set_idle(RECESSIVE, 1'b0);
    wait_clocks(2 * cur_n);
    dominant_samples = 0;
    foreach (sp_values[index]) if (sp_values[index] == DOMINANT) dominant_samples++;
    check(be_cycles.size() == dominant_samples, $sformatf(
          "%0d bit errors for %0d dominant samples", be_cycles.size(), dominant_samples));
    foreach (be_cycles[index]) begin
      check(count_cycles_in(sp_cycles, be_cycles[index], be_cycles[index]) == 1,
            "o_bit_error with o_sample_point");
    end
    u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
    check(value == 16'(dominant_samples), $sformatf("BIT_ERROR_COUNT %0d", value));
    check(u_harness.irq, "o_irq on BIT_ERROR with its mask bit");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h00);
    // The node's own frame: its late echo is ignored while it drives dominant
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    wait_bus_idle();
    clear_logs();
    @(negedge clk);
    node_bits = '{
        DOMINANT,
        RECESSIVE,
        DOMINANT,
        RECESSIVE,
        RECESSIVE,
        DOMINANT,
        DOMINANT,
        RECESSIVE,
        DOMINANT,
        RECESSIVE
    };
    wait_clocks(14 * cur_n);
    check(hs_cycles.size() == 1, "the node hard-syncs on its own start of frame");
    check(rs_cycles.size() == 0, "no resync on the node's own late echo");
    check(be_cycles.size() == 0, "no bit error on the node's own frame");
    u_harness.read_reg16(ADDR_PHASE_ERROR_LAST_LO, value);
    // can_tx changes two clocks into the bit; the echo arrives loop delay + 0.5 ns later and is
    // filtered S + P clocks after its first sampling edge
    check($signed(value) == 2 + (LOOP_DELAY_NS + CLK_NS) / CLK_NS + SYNC_STAGES + cur_prescaler,
          $sformatf("phase error of the ignored echo %0d", $signed(value)));
    u_harness.read_reg(ADDR_FLAGS, flags);
    check(!flags[FLAG_RESYNC_LIMITED], "ignored echo is not a limited resync");
    end_scenario();
  endtask

  task automatic scenario_reset_in_operation();
    bit frame[$];
    logic [63:0] data;
    logic [7:0] value;
    int first_hs;
    int run;
    bit ok;
    begin_scenario("reset in operation: mid-frame, then integration; SPI frame across reset");
    configure(4, 7, 5, 3, 2);
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h7F);
    wait_bus_idle();
    frame.delete();
    u_remote.append_frame(frame, 60, 3);
    u_remote.append_level(frame, RECESSIVE, 12);
    u_remote.append_frame(frame, 20, 3);
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(25 * cur_n + 17);
        apply_reset(3);
        clear_logs();
      end
    join
    wait_clocks(12 * cur_n);
    set_current_timing(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
                       DEFAULT_SJW);
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'd3, 8'd3, 8'd4, 8'd8, 8'd5}, "reset restores the active set");
    expect_reg(ADDR_IRQ_MASK, 8'h00, 8'hFF, "reset clears IRQ_MASK");
    // the rest of the frame may set BIT_ERROR or RESYNC_LIMITED again
    expect_reg(ADDR_FLAGS, 8'h00, 8'h3E, "reset clears FLAGS");
    // No hard sync before 10 consecutive recessive samples
    first_hs = -1;
    foreach (sp_hs[index]) begin
      if (sp_hs[index] && (first_hs < 0)) first_hs = index;
    end
    check(first_hs >= HS_ENABLE_BITS - 1, "hard sync enabled only after 10 samples");
    if (first_hs >= HS_ENABLE_BITS - 1) begin
      ok = 1'b1;
      for (int index = first_hs - HS_ENABLE_BITS + 1; index <= first_hs; index++) begin
        if (sp_values[index] != RECESSIVE) ok = 1'b0;
      end
      check(ok, "the 10 samples before hard sync enable are recessive");
      check(hs_cycles.size() >= 1 && hs_cycles[0] > sp_cycles[first_hs],
            "the first hard sync after reset follows the enable");
      run = 0;
      for (int index = 0; index < first_hs; index++) begin
        run = (sp_values[index] == RECESSIVE) ? run + 1 : 0;
        check(run < HS_ENABLE_BITS, "hard sync enabled at the first run of 10");
      end
    end
    // An SPI write in progress when reset ends is ignored until CS_n has been high
    wait_bus_idle();
    fork
      u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h7F);
      begin
        wait_clocks(30);
        apply_reset(2);
      end
    join
    expect_reg(ADDR_IRQ_MASK, 8'h00, 8'hFF, "write frame across reset ignored");
    expect_reg(ADDR_SPI_DROP_COUNT, 8'h00, 8'hFF, "frame across reset not counted as dropped");
    expect_reg(ADDR_FLAGS, 8'h00, 8'hFF, "no flag from the frame across reset");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h41);
    u_harness.read_reg(ADDR_IRQ_MASK, value);
    check(value == 8'h41, "the next frame after reset is taken");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h00);
    end_scenario();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Operating modes, triple sampling, CRC frames and the configuration lock
  // ---------------------------------------------------------------------------------------------
  task automatic wait_node_done();
    int waited;
    waited = 0;
    while ((node_bits.size() > 0) && (waited < 400000)) begin
      @(negedge clk);
      waited++;
    end
    check(node_bits.size() == 0, "the node's bits were all presented");
  endtask

  // The commit waits for the derived values: with the shadow write applied in clock w (the clock
  // after the synchronized CS_n rise), it lands on the first bit end from clock w + 11 on. CS_n
  // rises on a falling clock edge here, so the next rising edge is the first that samples it.
  task automatic scenario_ready_exact();
    longint cs_high_cycle;
    longint ready_cycle;
    longint commit_cycle;
    int new_n;
    int old_n;
    int at_ready;
    int one_bit_after;
    begin_scenario("derived values ready from clock w + 11: commit at the first bit end after");
    configure(1, 1, 1, 2, 1);
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h10);
    at_ready = 0;
    one_bit_after = 0;
    for (int phase = 0; phase < 14; phase++) begin
      clear_flags();
      wait_clocks(30);
      check(!u_harness.irq, "no IRQ before the write");
      clear_logs();
      @(negedge clk);
      while (!u_harness.tx_point) @(negedge clk);
      wait_clocks(phase);
      fork
        if (phase % 2 == 0) write_shadow(1, 1, 2, 2, 1);
        else write_shadow(1, 1, 1, 2, 1);
        begin
          @(posedge u_harness.spi_cs_n);
          @(posedge clk);
          #1;
          cs_high_cycle = cycle;
        end
      join
      wait_clocks(40);
      new_n = (phase % 2 == 0) ? 6 : 5;
      old_n = (phase % 2 == 0) ? 5 : 6;
      // cs_high_cycle is the clock after the first sampling edge: the synchronized rise is seen
      // one clock later and the write applied one clock after that
      ready_cycle = cs_high_cycle + 2 + 11;
      commit_cycle = -1;
      foreach (tx_cycles[index]) begin
        if ((commit_cycle < 0) && (tx_cycles[index] - 2 >= ready_cycle)) begin
          commit_cycle = tx_cycles[index] - 2;
        end
      end
      check(irq_rise_cycles.size() == 1 && irq_rise_cycles[0] == commit_cycle + 2, $sformatf(
            "phase %0d: o_irq on CONFIG_COMMITTED %0d clocks after the write clock, expected %0d",
            phase,
            irq_rise_cycles.size() ? irq_rise_cycles[0] - (cs_high_cycle + 2) : -1,
            commit_cycle + 2 - (cs_high_cycle + 2)
            ));
      check(count_cycles_in(tx_cycles, commit_cycle + 2 + new_n, commit_cycle + 2 + new_n) == 1,
            $sformatf("phase %0d: the new bit length follows the commit", phase));
      // a readiness one clock later moves the first case, one clock earlier the second
      if (commit_cycle == ready_cycle) at_ready++;
      if (commit_cycle == ready_cycle + old_n - 1) one_bit_after++;
      ready_cases++;
    end
    check(at_ready > 0, "a bit end in the clock the derived values become ready");
    check(one_bit_after > 0, "a bit end in the clock before they become ready");
    u_harness.spi_write(ADDR_IRQ_MASK, 1, 64'h00);
    clear_flags();
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    end_scenario();
  endtask

  // Writes mode and SAM at an idle bus, waits for the commit and checks the mode registers
  task automatic configure_mode(input op_mode_e new_mode, input bit sam);
    bit done;
    logic [7:0] expected;
    wait_bus_idle();
    u_harness.spi_write(ADDR_SHADOW_MODE, 2, {48'h0, 7'h0, sam, 6'h0, new_mode});
    wait_not_pending(done);
    check(done, "mode and SAM commit at an idle bus");
    expect_reg(ADDR_ACTIVE_MODE, 8'(new_mode), 8'hFF, "ACTIVE_MODE after the commit");
    expect_reg(ADDR_ACTIVE_SAM, 8'(sam), 8'hFF, "ACTIVE_SAM after the commit");
    expected = '0;
    expected[STATUS2_MODE_LSB+:2] = new_mode;
    expected[STATUS2_SAM] = sam;
    expect_reg(ADDR_STATUS2, expected, 8'hFF, "STATUS2 after the commit");
    check(u_harness.mode == new_mode, $sformatf(
          "o_mode %0d after the commit, expected %0d", u_harness.mode, new_mode));
  endtask

  task automatic scenario_mode_mid_frame();
    bit frame[$];
    logic [7:0] status;
    longint idle_cycle;
    longint commit_cycle;
    longint frame_start;
    begin_scenario("mode write mid-frame: in force only after the frame and 11 idle bits");
    clear_flags();
    wait_bus_idle();
    // past the clock of the idle rise, so that the log holds only the rise after the frame
    wait_clocks(2);
    clear_logs();
    frame.delete();
    u_remote.append_frame(frame, 90, 3);
    frame_start = cycle;
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(30 * cur_n);
        u_harness.spi_write(ADDR_SHADOW_MODE, 1, 64'(MODE_LISTEN_ONLY));
        u_harness.read_reg(ADDR_STATUS, status);
        check((status & (BIT_PENDING | BIT_VALID)) == (BIT_PENDING | BIT_VALID), $sformatf(
              "STATUS pending and valid after the mode write: 0x%02h", status));
        expect_reg(ADDR_SHADOW_MODE, 8'(MODE_LISTEN_ONLY), 8'hFF, "SHADOW_MODE holds the write");
        expect_reg(ADDR_ACTIVE_MODE, 8'(MODE_NORMAL), 8'hFF, "ACTIVE_MODE unchanged mid-frame");
        expect_reg(ADDR_STATUS2, 8'h00, 8'hFF, "STATUS2 unchanged mid-frame");
        check(u_harness.mode == MODE_NORMAL, "o_mode NORMAL during the frame");
      end
    join
    wait_clocks(13 * cur_n);
    u_harness.read_reg(ADDR_STATUS, status);
    check(!status[STATUS_SHADOW_PENDING], "pending clears after the frame and 11 idle bits");
    check(idle_rise_cycles.size() == 1, $sformatf(
          "bus idle rises once after the frame (%0d, first %0d clocks after the start)",
          idle_rise_cycles.size(),
          idle_rise_cycles.size() ? idle_rise_cycles[0] - frame_start : -1
          ));
    check(mode_cycles.size() == 1, $sformatf("o_mode changes once (%0d)", mode_cycles.size()));
    if ((idle_rise_cycles.size() == 1) && (mode_cycles.size() == 1)) begin
      idle_cycle   = idle_rise_cycles[0];
      commit_cycle = idle_cycle - 1 + (cur_n - 1 - cur_sp);
      check(mode_cycles[0] == commit_cycle + 1, $sformatf(
            "o_mode changes in the first clock of the bit after the commit: %0d, expected %0d",
            mode_cycles[0] - idle_cycle,
            commit_cycle + 1 - idle_cycle
            ));
      check(mode_values[0] == MODE_LISTEN_ONLY, "o_mode shows LISTEN_ONLY");
      check(count_cycles_in(tx_cycles, commit_cycle + 2, commit_cycle + 2) == 1,
            "the first bit in the new mode starts right after the commit bit end");
    end
    expect_reg(ADDR_FLAGS, 8'h10, 8'h18, "CONFIG_COMMITTED set, CONFIG_REFUSED clear");
    expect_reg(ADDR_STATUS2, 8'h02, 8'hFF, "STATUS2 MODE = LISTEN_ONLY");
    mode_scenarios++;
    end_scenario();
  endtask

  // The node tries to send its own frame in LISTEN_ONLY while a remote frame runs
  task automatic scenario_listen_only();
    bit frame[$];
    bit node_frame[$];
    int first_sp;
    logic [15:0] value;
    begin_scenario("listen-only: receives the remote frame, o_can_tx never dominant, no bit error");
    if (u_harness.mode != MODE_LISTEN_ONLY) configure_mode(MODE_LISTEN_ONLY, 1'b0);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    clear_flags();
    wait_bus_idle();
    clear_logs();
    frame.delete();
    u_remote.append_frame(frame, 50, 3);
    node_frame.delete();
    u_remote.append_frame(node_frame, 40, 0);
    node_frame[node_frame.size()-1] = RECESSIVE;
    @(negedge clk);
    node_bits = node_frame;
    u_remote.drive_bits(frame, real'(cur_n * CLK_NS / 2) + 3.0);
    wait_node_done();
    wait_clocks(4 * cur_n);
    check(can_tx_dominant_clocks == 0, $sformatf(
          "o_can_tx dominant for %0d clocks in listen-only", can_tx_dominant_clocks));
    check(be_cycles.size() == 0, $sformatf("%0d bit errors in listen-only", be_cycles.size()));
    check(hs_cycles.size() == 1, $sformatf(
          "one hard sync on the remote start of frame (%0d)", hs_cycles.size()));
    if (hs_cycles.size() == 1) begin
      first_sp = -1;
      foreach (sp_cycles[index])
      if ((first_sp < 0) && (sp_cycles[index] > hs_cycles[0])) first_sp = index;
      check((first_sp >= 0) && (sp_values.size() >= first_sp + frame.size()),
            "sample points for the whole remote frame");
      if ((first_sp >= 0) && (sp_values.size() >= first_sp + frame.size())) begin
        for (int index = 0; index < frame.size(); index++) begin
          check(sp_values[first_sp+index] == frame[index], $sformatf(
                "listen-only bit %0d sampled %b, sent %b",
                index,
                sp_values[first_sp+index],
                frame[index]
                ));
        end
      end
    end
    u_harness.read_reg16(ADDR_BIT_ERROR_COUNT_LO, value);
    check(value == 16'h0, "BIT_ERROR_COUNT stays 0 in listen-only");
    u_harness.read_reg16(ADDR_LOOP_DELAY_LAST_LO, value);
    check(value == 16'h0, "no loop-delay record in listen-only");
    u_harness.read_reg16(ADDR_HARD_SYNC_COUNT_LO, value);
    check(value == 16'h1, $sformatf("HARD_SYNC_COUNT %0d", value));
    mode_scenarios++;
    end_scenario();
  endtask

  // The node's frame goes round inside the block; the pin carries unrelated traffic
  task automatic scenario_internal_loopback();
    bit frame[$];
    bit node_frame[$];
    longint load_cycle;
    longint first_tx;
    int first_sp;
    logic [15:0] value;
    begin_scenario("internal loopback: own frame received, pin traffic ignored, P + 1 latency");
    configure_mode(MODE_LOOPBACK_INTERNAL, 1'b0);
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    clear_flags();
    wait_bus_idle();
    clear_logs();
    frame.delete();
    u_remote.append_frame(frame, 60, 3);
    node_frame.delete();
    u_remote.append_frame(node_frame, 40, 0);
    node_frame[node_frame.size()-1] = RECESSIVE;
    // unrelated pin traffic: a remote frame starting first, and noise on the line
    u_noise.start_random(500, 3000, 5, 4 * cur_prescaler * CLK_NS);
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(3 * cur_n + 11);
        @(negedge clk);
        while (!u_harness.sample_point) @(negedge clk);
        @(negedge clk);
        load_cycle = cycle;
        node_bits  = node_frame;
        wait_node_done();
      end
    join
    u_noise.stop_random();
    wait_clocks(4 * cur_n);
    check(can_tx_dominant_clocks == 0, $sformatf(
          "o_can_tx dominant for %0d clocks in internal loopback", can_tx_dominant_clocks));
    check(be_cycles.size() == 0, $sformatf("%0d bit errors on the own frame", be_cycles.size()));
    check(hs_cycles.size() == 1, $sformatf(
          "one hard sync, on the own start of frame (%0d)", hs_cycles.size()));
    // the first bit is presented at the next sample point and taken at the transmit point after
    first_tx = first_after(tx_cycles, first_after(sp_cycles, load_cycle));
    if (hs_cycles.size() == 1) begin
      check(hs_cycles[0] == first_tx + cur_prescaler + 3, $sformatf(
            "hard sync %0d clocks after the transmit point, expected P + 3 = %0d",
            hs_cycles[0] - first_tx,
            cur_prescaler + 3
            ));
      first_sp = -1;
      foreach (sp_cycles[index])
      if ((first_sp < 0) && (sp_cycles[index] > hs_cycles[0])) first_sp = index;
      check((first_sp >= 0) && (sp_values.size() >= first_sp + node_frame.size()),
            "sample points for the whole own frame");
      if ((first_sp >= 0) && (sp_values.size() >= first_sp + node_frame.size())) begin
        for (int index = 0; index < node_frame.size(); index++) begin
          check(sp_values[first_sp+index] == node_frame[index], $sformatf(
                "loopback bit %0d sampled %b, sent %b",
                index,
                sp_values[first_sp+index],
                node_frame[index]
                ));
        end
      end
    end
    u_harness.read_reg16(ADDR_LOOP_DELAY_LAST_LO, value);
    check(value == 16'h0, "no loop-delay record in internal loopback");
    u_harness.read_reg16(ADDR_HARD_SYNC_COUNT_LO, value);
    check(value == 16'h1, $sformatf("HARD_SYNC_COUNT %0d: the pin traffic is ignored", value));
    configure_mode(MODE_NORMAL, 1'b0);
    mode_scenarios++;
    end_scenario();
  endtask

  // Start of frame, then one bit of the given level with a pulse of the other level covering
  // positions first_pos .. first_pos + width - 1 of that bit as rx_level sees it
  task automatic sam_case(input logic bit_level, input int first_pos, input int width,
                          input logic expected, input string what);
    longint start_cycle;
    int first_sp;
    wait_bus_idle();
    clear_logs();
    start_at(3, start_cycle);
    remote_clocks(DOMINANT, cur_n);
    remote_clocks(bit_level, first_pos);
    remote_clocks(!bit_level, width);
    remote_clocks(bit_level, cur_n - first_pos - width);
    remote_clocks(RECESSIVE, 13 * cur_n);
    check(hs_cycles.size() == 1, $sformatf("%s: one hard sync (%0d)", what, hs_cycles.size()));
    check(rs_cycles.size() == 0 || (bit_level == DOMINANT && expected == RECESSIVE), $sformatf(
          "%s: the pulse is no resynchronizing edge", what));
    first_sp = -1;
    if (hs_cycles.size() > 0) begin
      foreach (sp_cycles[index])
      if ((first_sp < 0) && (sp_cycles[index] > hs_cycles[0])) first_sp = index;
    end
    check((first_sp >= 0) && (sp_values.size() > first_sp + 1), {what, ": sample points"});
    if ((first_sp >= 0) && (sp_values.size() > first_sp + 1)) begin
      check(sp_values[first_sp] == DOMINANT, {what, ": start of frame sampled dominant"});
      check(sp_values[first_sp+1] == expected, $sformatf(
            "%s: bit sampled %b, expected %b", what, sp_values[first_sp+1], expected));
    end
    sam_cases++;
  endtask

  task automatic scenario_triple_sampling();
    int pulse;
    int first_pos, second_pos;
    begin_scenario("triple sampling: a pulse of one quantum plus a clock on one sample");
    configure(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
              DEFAULT_SJW);
    configure_mode(MODE_NORMAL, 1'b1);
    // longer than the filter (P + 1 samples pass it), shorter than the spacing of two samples + 2
    pulse = cur_prescaler + 2;
    first_pos = cur_sp - 2 * cur_prescaler;
    second_pos = cur_sp - cur_prescaler;
    sam_case(RECESSIVE, first_pos - 2, pulse, RECESSIVE, "dominant pulse on the first sample");
    sam_case(RECESSIVE, second_pos - 2, pulse, RECESSIVE, "dominant pulse on the second sample");
    sam_case(RECESSIVE, cur_sp - 1, pulse, RECESSIVE, "dominant pulse on the sample clock");
    sam_case(DOMINANT, cur_sp - 1, pulse, DOMINANT, "recessive pulse on the sample clock");
    sam_case(DOMINANT, second_pos - 2, pulse, DOMINANT, "recessive pulse on the second sample");
    sam_case(RECESSIVE, second_pos - 1, pulse, DOMINANT, "dominant pulse on two samples");
    sam_case(DOMINANT, second_pos - 1, pulse, RECESSIVE, "recessive pulse on two samples");
    configure_mode(MODE_NORMAL, 1'b0);
    sam_case(RECESSIVE, cur_sp - 1, pulse, DOMINANT, "single sampling: pulse on the sample clock");
    sam_case(RECESSIVE, second_pos - 2, pulse, RECESSIVE,
             "single sampling: pulse on the second sample");
    check(u_model.model_sam_overrides > 0, "the majority outvoted the sample-clock value");
    end_scenario();
  endtask

  // CRC-8 of the specification over a byte list
  function automatic logic [7:0] crc_over(input logic [7:0] frame_bytes[$]);
    logic [7:0] crc;
    crc = SPI_CRC_INIT;
    foreach (frame_bytes[index]) crc = spi_crc_byte(crc, frame_bytes[index]);
    return crc;
  endfunction

  task automatic send_bytes(input logic [7:0] frame_bytes[$], output logic [7:0] miso_bytes[$]);
    logic [127:0] bits;
    logic [127:0] miso_bits;
    bits = '0;
    foreach (frame_bytes[index]) bits[127-8*index-:8] = frame_bytes[index];
    @(negedge clk);
    u_harness.u_spi.frame_bits(bits, 8 * frame_bytes.size(), miso_bits);
    miso_bytes.delete();
    foreach (frame_bytes[index]) miso_bytes.push_back(miso_bits[127-8*index-:8]);
  endtask

  task automatic crc_write(input logic [6:0] addr, input logic [7:0] data_bytes[$]);
    logic [7:0] frame_bytes[$];
    logic [7:0] miso_bytes [$];
    frame_bytes = data_bytes;
    frame_bytes.push_front({1'b1, addr});
    frame_bytes.push_back(crc_over(frame_bytes));
    send_bytes(frame_bytes, miso_bytes);
  endtask

  // CRC read of len bytes; checks the CRC byte the slave returns
  task automatic crc_read(input logic [6:0] addr, input int len, output logic [7:0] data_bytes[$]);
    logic [7:0] frame_bytes[$];
    logic [7:0] miso_bytes [$];
    logic [7:0] crc_bytes  [$];
    frame_bytes.push_back({1'b0, addr});
    frame_bytes.push_back(8'(len));
    for (int index = 0; index < len; index++) frame_bytes.push_back(8'h00);
    send_bytes(frame_bytes, miso_bytes);
    data_bytes.delete();
    crc_bytes.push_back({1'b0, addr});
    for (int index = 1; index <= len; index++) begin
      data_bytes.push_back(miso_bytes[index]);
      crc_bytes.push_back(miso_bytes[index]);
    end
    check(miso_bytes[len+1] == crc_over(crc_bytes), $sformatf(
          "CRC read of 0x%02h: CRC byte 0x%02h, expected 0x%02h",
          addr,
          miso_bytes[len+1],
          crc_over(
              crc_bytes
          )
          ));
  endtask

  task automatic crc_expect(input logic [6:0] addr, input logic [7:0] expected, input string what);
    logic [7:0] data_bytes[$];
    crc_read(addr, 1, data_bytes);
    check(data_bytes[0] == expected, $sformatf(
          "%s: register 0x%02h expected 0x%02h got 0x%02h", what, addr, expected, data_bytes[0]));
  endtask

  task automatic scenario_crc_frames();
    logic [7:0] frame_bytes[$];
    logic [7:0] miso_bytes[$];
    logic [7:0] data_bytes[$];
    bit done;
    begin_scenario("CRC frames: worked examples, bit errors, cut frames, LEN rules, switching");
    check(crc_over('{8'h88, 8'h05, 8'h08, 8'h04, 8'h03, 8'h03}) == 8'hCC,
          "CRC of the worked write example");
    check(crc_over('{8'h00, 8'h5C}) == 8'h44, "CRC of the worked read example");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h05);
    // the frame that switched it was plain; the format applies from the next frame
    crc_expect(ADDR_CONTROL, 8'h04, "CONTROL reads SPI_CRC_EN back");
    send_bytes('{8'h00, 8'h01, 8'h00}, miso_bytes);
    check(miso_bytes[0] == 8'h00 && miso_bytes[1] == ID_VALUE && miso_bytes[2] == 8'h44, $sformatf(
          "worked read example: MISO %02h %02h %02h", miso_bytes[0], miso_bytes[1], miso_bytes[2]));
    wait_bus_idle();
    send_bytes('{8'h88, 8'h05, 8'h08, 8'h04, 8'h03, 8'h03, 8'hCC}, miso_bytes);
    crc_expect(ADDR_STATUS2, 8'h00, "STATUS2 after the worked write");
    for (int poll = 0; poll < 40; poll++) begin
      crc_read(ADDR_STATUS, 1, data_bytes);
      if (!data_bytes[0][STATUS_SHADOW_PENDING]) break;
    end
    crc_expect(ADDR_FLAGS, 8'h10, "worked write applied and committed");
    crc_write(ADDR_FLAGS, '{8'h7F});
    crc_expect(ADDR_FLAGS, 8'h00, "CRC write to FLAGS applied");
    // one flipped bit anywhere: CRC error, nothing applied, no drop counted
    // (bit 0 would turn the command into a read, which the LEN rule drops instead)
    for (int flip = 1; flip < 24; flip += 5) begin
      frame_bytes = '{8'h85, 8'h55, 8'h00};
      frame_bytes[2] = crc_over('{8'h85, 8'h55});
      frame_bytes[flip/8][7-(flip%8)] = !frame_bytes[flip/8][7-(flip%8)];
      send_bytes(frame_bytes, miso_bytes);
    end
    crc_expect(ADDR_IRQ_MASK, 8'h00, "corrupted writes change nothing");
    crc_expect(ADDR_SPI_CRC_ERROR_COUNT, 8'd5, "SPI_CRC_ERROR_COUNT counts the corrupted writes");
    crc_expect(ADDR_SPI_DROP_COUNT, 8'd0, "CRC errors are not counted as drops");
    crc_expect(ADDR_FLAGS2, 8'h08, "FLAGS2.SPI_CRC_ERROR");
    // a write cut before its CRC byte, and one with no data byte before the CRC
    frame_bytes = '{8'h85, 8'h33, 8'h44};
    send_bytes(frame_bytes, miso_bytes);
    frame_bytes = '{8'h85, 8'h00};
    frame_bytes[1] = crc_over('{8'h85});
    send_bytes(frame_bytes, miso_bytes);
    crc_expect(ADDR_SPI_DROP_COUNT, 8'd1, "CRC write with no data byte is dropped");
    crc_expect(ADDR_SPI_CRC_ERROR_COUNT, 8'd6, "write cut before its CRC byte is a CRC error");
    // read LEN rules: 0, beyond SPI_MAX_BYTES, frame length not LEN + 1
    send_bytes('{8'h00, 8'h00, 8'h00}, miso_bytes);
    send_bytes('{8'h00, 8'h09, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00},
               miso_bytes);
    send_bytes('{8'h00, 8'h02, 8'h00}, miso_bytes);
    send_bytes('{8'h00, 8'h01, 8'h00, 8'h00}, miso_bytes);
    crc_expect(ADDR_SPI_DROP_COUNT, 8'd5, "CRC reads with a bad LEN or length are dropped");
    crc_read(ADDR_ID, SPI_MAX, data_bytes);
    check(data_bytes[0] == ID_VALUE && data_bytes[1] == VERSION_VALUE,
          "CRC read of SPI_MAX_BYTES bytes");
    crc_read(ADDR_SNAPSHOT_FIRST, SPI_MAX, data_bytes);
    // back to plain frames: the switch frame itself is CRC-protected
    crc_write(ADDR_CONTROL, '{8'h01});
    expect_reg(ADDR_CONTROL, 8'h00, 8'hFF, "plain frames again");
    expect_reg(ADDR_SPI_CRC_ERROR_COUNT, 8'd0, 8'hFF, "CLEAR_COUNTERS clears the CRC count");
    u_harness.spi_write(ADDR_FLAGS2, 1, 64'h0F);
    crc_scenarios++;
    end_scenario();
  endtask

  task automatic scenario_lock_mid_frame();
    bit frame[$];
    logic [7:0] status;
    logic [63:0] data;
    begin_scenario("configuration lock set mid-frame: later shadow writes ignored and counted");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h1);
    clear_flags();
    u_harness.spi_write(ADDR_FLAGS2, 1, 64'h0F);
    u_harness.spi_write(ADDR_IRQ_MASK2, 1, 64'h02);
    wait_bus_idle();
    clear_logs();
    frame.delete();
    u_remote.append_frame(frame, 90, 3);
    fork
      u_remote.drive_bits(frame, 3.0);
      begin
        wait_clocks(20 * cur_n);
        write_shadow(4, 7, 5, 3, 2);
        u_harness.spi_write(ADDR_CONTROL, 1, 64'h02);
        expect_reg(ADDR_CONTROL, 8'h02, 8'hFF, "CONTROL.LOCK reads back");
        check(!u_harness.irq, "no IRQ before a locked write");
        write_shadow(6, 2, 2, 2, 1);
        u_harness.spi_read(ADDR_SHADOW_PRESCALER, 5, data);
        check(data[39:0] == {8'd2, 8'd3, 8'd5, 8'd7, 8'd4}, "the locked write left the shadow");
        u_harness.read_reg(ADDR_STATUS, status);
        check(status[STATUS_SHADOW_PENDING], "the write before the lock is still pending");
        expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'd1, 8'hFF, "LOCKED_WRITE_COUNT after one frame");
        expect_reg(ADDR_FLAGS2, 8'h02, 8'h02, "FLAGS2.LOCKED_WRITE");
        check(u_harness.irq, "o_irq on LOCKED_WRITE with its mask bit");
        // FLAGS is applied, IRQ_MASK is not; the frame counts once
        u_harness.spi_write(ADDR_FLAGS, 2, 64'h7F7F);
        expect_reg(ADDR_IRQ_MASK, 8'h00, 8'hFF, "IRQ_MASK locked");
        expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'd2, 8'hFF, "one count per frame");
        u_harness.spi_write(ADDR_SHADOW_MODE, 2, 64'h0101);
        expect_reg(ADDR_SHADOW_MODE, 8'h00, 8'hFF, "SHADOW_MODE locked");
        u_harness.spi_write(ADDR_IRQ_MASK2, 1, 64'h00);
        expect_reg(ADDR_IRQ_MASK2, 8'h02, 8'hFF, "IRQ_MASK2 locked");
        u_harness.spi_write(ADDR_CONTROL, 1, 64'h00);
        expect_reg(ADDR_CONTROL, 8'h02, 8'hFF, "writing 0 does not clear LOCK");
      end
    join
    wait_clocks(13 * cur_n);
    u_harness.spi_read(ADDR_ACTIVE_PRESCALER, 5, data);
    check(data[39:0] == {8'd2, 8'd3, 8'd5, 8'd7, 8'd4}, "the set written before the lock commits");
    expect_reg(ADDR_FLAGS, 8'h10, 8'h18, "CONFIG_COMMITTED while locked");
    set_current_timing(4, 7, 5, 3, 2);
    u_harness.spi_write(ADDR_FLAGS2, 1, 64'h02);
    wait_clocks(4);
    check(!u_harness.irq, "flag clearing works while locked");
    u_harness.spi_write(ADDR_CONTROL, 1, 64'h01);
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'd0, 8'hFF, "CLEAR_COUNTERS works while locked");
    // only reset clears the lock; a frame that sets LOCK and writes locked bytes is applied whole
    apply_reset(RESET_CLOCKS);
    expect_reg(ADDR_CONTROL, 8'h00, 8'hFF, "reset clears LOCK");
    u_harness.spi_write(ADDR_CONTROL, 6, {16'h0, 8'h0C, 8'h00, 8'h11, 8'h00, 8'h00, 8'h02});
    expect_reg(ADDR_IRQ_MASK, 8'h11, 8'hFF, "IRQ_MASK written by the locking frame");
    expect_reg(ADDR_IRQ_MASK2, 8'h0C, 8'hFF, "IRQ_MASK2 written by the locking frame");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'd0, 8'hFF, "the locking frame is no locked write");
    expect_reg(ADDR_CONTROL, 8'h02, 8'hFF, "LOCK set by the frame");
    apply_reset(RESET_CLOCKS);
    wait_clocks(12 * cur_n);
    lock_scenarios++;
    end_scenario();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main sequence and watchdog
  // ---------------------------------------------------------------------------------------------
  initial begin : p_watchdog
    wait (cycle >= WATCHDOG_CYCLES);
    $fatal(1, "tb_top_corners: watchdog after %0d cycles", cycle);
  end

  initial begin : p_main
    int seed;
    $timeformat(-9, 1, "", 0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_harness.u_spi.set_seed(seed);
    cases = 0;
    errors = 0;
    scenarios = 0;
    traffic_on = 1'b0;
    mode_last = MODE_NORMAL;
    can_tx_dominant_clocks = 0;
    mode_scenarios = 0;
    sam_cases = 0;
    crc_scenarios = 0;
    lock_scenarios = 0;
    ready_cases = 0;
    loop_delay_ns = LOOP_DELAY_NS;
    rst_n = 1'b0;
    tx_bit = RECESSIVE;
    tx_enable = 1'b0;
    node_idle_bit = RECESSIVE;
    node_idle_enable = 1'b0;
    bus_idle_last = 1'b0;
    irq_last = 1'b0;
    can_tx_last = 1'b1;
    set_current_timing(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1, DEFAULT_PHASE_SEG2,
                       DEFAULT_SJW);
    // Random initial state: no reset for a few clocks, then reset
    wait_clocks(5);
    apply_reset(RESET_CLOCKS);
    wait_clocks(2);
    scenario_reset_values();
    scenario_integration();
    scenario_latency();
    scenario_sjw();
    scenario_phase_seg2();
    scenario_extreme_timing();
    scenario_intermission();
    scenario_config_mid_frame();
    scenario_glitches();
    scenario_adjacent_glitch();
    scenario_bus_timeout();
    scenario_tx_timeout();
    scenario_refused();
    scenario_bad_spi();
    scenario_bit_error_and_echo();
    scenario_ready_exact();
    scenario_mode_mid_frame();
    scenario_listen_only();
    scenario_internal_loopback();
    scenario_triple_sampling();
    scenario_crc_frames();
    scenario_lock_mid_frame();
    scenario_saturation();
    scenario_reset_in_operation();
    wait_clocks(100);
    $display("MODEL clock checks=%0d read checks=%0d errors=%0d commits=%0d refusals=%0d",
             u_model.pin_checks, u_model.read_checks, u_model.errors, u_model.model_commits,
             u_model.model_refusals);
    $display("MODEL hard syncs=%0d resyncs=%0d limited=%0d bit errors=%0d drops=%0d",
             u_model.model_hard_syncs, u_model.model_resyncs, u_model.model_limited,
             u_model.model_bit_errors, u_model.model_drops);
    $display("MODEL commit clocks held by readiness=%0d by an SPI frame=%0d, commits %s%0d",
             u_model.ready_blocked_clocks, u_model.busy_blocked_clocks,
             "within one bit of readiness=", u_model.ready_edge_commits);
    $display("MODEL clearing writes in an event clock: FLAGS %0d, CLEAR_COUNTERS %0d",
             u_model.w1c_with_event, u_model.clear_with_event);
    $display("MODEL commits by mode NORMAL=%0d LISTEN_ONLY=%0d LOOPBACK_INTERNAL=%0d %s%0d",
             u_model.mode_commits[0], u_model.mode_commits[1], u_model.mode_commits[2],
             "LOOPBACK_EXTERNAL=", u_model.mode_commits[3]);
    $display("MODEL triple-sampled bits=%0d majority overrides=%0d loop-delay records=%0d %s%0d",
             u_model.model_sam_clocks, u_model.model_sam_overrides, u_model.model_loop_records,
             "late=", u_model.model_loop_late);
    $display("MODEL CRC frames=%0d errors=%0d drops=%0d locked writes=%0d lock sets=%0d",
             u_model.model_crc_frames, u_model.model_crc_errors, u_model.model_crc_drops,
             u_model.model_locked_writes, u_model.model_lock_sets);
    $display("FIGURE tb_top_corners scenarios=%0d mode_scenarios=%0d sam_cases=%0d %s%0d %s%0d",
             scenarios, mode_scenarios, sam_cases, "crc_scenarios=", crc_scenarios,
             "lock_scenarios=", lock_scenarios);
    $display("FIGURE tb_top_corners readiness_phases=%0d", ready_cases);
    cases += u_model.read_checks;
    errors += u_model.errors;
    $display("RESULT tb_top_corners cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_corners: %0d errors", errors);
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
