// Integrity features of olive_sync_top at its pins: the configuration lock, single-bit upsets
// forced into the parity-protected flops (fail-silent transmitter, flag, interrupt, recovery by a
// new commit or by reset) while a remote node and this node drive bits, and CRC-8 SPI frames.
`timescale 1ns / 1ps
module tb_top_integrity;
  import olive_sync_pkg::*;

  localparam int CLK_NS = 25;
  localparam int RESET_CLOCKS = 6;
  localparam longint WATCHDOG_CLOCKS = 20_000_000;
  localparam int CABLE_NS = 40;
  localparam int IDLE_WAIT_LIMIT = 2_000_000;
  localparam int BUS_IDLE_MARGIN_BITS = 12;
  localparam int FRAME_PAYLOAD_BITS = 24;
  localparam int FRAME_TAIL_BITS = 3;
  localparam int NODE_PATTERN_BITS = 12;
  localparam logic [NODE_PATTERN_BITS-1:0] NODE_PATTERN = 12'b0110_1001_1101;
  localparam int POSITION_SPAN = 32768;  // a 15-bit position past a shortened bit end wraps
  localparam int UNRECOVERABLE_WAIT_BITS = 40;
  localparam logic [7:0] ALL_FLAGS = 8'hFF;
  localparam logic [7:0] STATUS_PENDING_BIT = 8'h01 << STATUS_SHADOW_PENDING;
  localparam logic [7:0] STATUS_VALID_BIT = 8'h01 << STATUS_SHADOW_VALID;
  localparam logic [7:0] CONTROL_LOCK_BIT = 8'h01 << CONTROL_LOCK;
  localparam logic [7:0] CONTROL_CRC_BIT = 8'h01 << CONTROL_SPI_CRC_EN;
  localparam logic [7:0] CONTROL_CLEAR_BIT = 8'h01 << CONTROL_CLEAR_COUNTERS;
  localparam logic [7:0] FAULT_FLAG = 8'h01 << FLAG2_CONFIG_FAULT;
  localparam logic [7:0] LOCKED_FLAG = 8'h01 << FLAG2_LOCKED_WRITE;
  localparam logic [7:0] CRC_ERROR_FLAG = 8'h01 << FLAG2_SPI_CRC_ERROR;
  localparam logic [7:0] COMMITTED_FLAG = 8'h01 << FLAG_CONFIG_COMMITTED;
  localparam logic [7:0] REFUSED_FLAG = 8'h01 << FLAG_CONFIG_REFUSED;
  localparam logic [7:0] DROPPED_FLAG = 8'h01 << FLAG_SPI_DROPPED;
  localparam int SHADOW_FIELDS = 7;
  // Bits of the directed upsets: bit_last 79 -> 77, mode NORMAL -> LOOPBACK_INTERNAL,
  // sp_pos 65 -> 81 (beyond the bit end)
  localparam int DERIVED_BIT_LAST_BIT1 = 3 * POS_W + 1;
  localparam int ACTIVE_MODE_BIT1 = FIELD_W + 1;
  localparam int DERIVED_SP_POS_BIT4 = 4 * POS_W + 4;
  // FLAGS2 bits this bench provokes; LOOP_DELAY_LATE follows this node's echo timing
  localparam logic [7:0] FLAGS2_INTEGRITY = FAULT_FLAG | LOCKED_FLAG | CRC_ERROR_FLAG;

  // The protected flops, in the order of the specification
  localparam int NUM_TARGETS = 8;
  localparam int T_ACTIVE = 0;
  localparam int T_ACTIVE_MODE = 1;
  localparam int T_FIELD_PARITY = 2;
  localparam int T_DERIVED = 3;
  localparam int T_DERIVED_PARITY = 4;
  localparam int T_SHADOW = 5;
  localparam int T_SHADOW_MODE = 6;
  localparam int T_SHADOW_PARITY = 7;
  localparam int TARGET_BITS[NUM_TARGETS] = '{
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W,
      $bits(timing_derived_t),
      DERIVED_PARITY_W,
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W
  };
  localparam string TARGET_NAMES[NUM_TARGETS] = '{
      "u_cfg.active_r",
      "u_cfg.active_mode_r",
      "u_cfg.field_parity_r",
      "u_cfg.derived_r",
      "u_cfg.derived_parity_r",
      "u_regs.shadow_r",
      "u_regs.shadow_mode_r",
      "u_regs.shadow_parity_r"
  };

  localparam timing_t DEFAULT_TIMING = '{
      prescaler: 8'(DEFAULT_PRESCALER),
      prop_seg: 8'(DEFAULT_PROP_SEG),
      phase_seg1: 8'(DEFAULT_PHASE_SEG1),
      phase_seg2: 8'(DEFAULT_PHASE_SEG2),
      sjw: 8'(DEFAULT_SJW)
  };
  localparam int DEFAULT_BIT_CLOCKS = (1 + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1
                                       + DEFAULT_PHASE_SEG2) * DEFAULT_PRESCALER;

  // ---------------------------------------------------------------------------------------------
  // Clock, pins, bus
  // ---------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic remote_line;
  logic can_rx;
  logic tx_bit;
  logic tx_enable;

  olive_sync_tb_harness #(
      .NAME           ("tb_top_integrity"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .REMOTES        (1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (tx_bit),
      .i_tx_enable (tx_enable),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd(remote_line),
      .o_remote_rxd(),
      .o_bus_line  ()
  );

  olive_sync_tb_bit_driver u_remote (.o_line(remote_line));

  // ---------------------------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------------------------
  int unsigned cases;
  int unsigned errors;
  string section;
  longint cycle;

  task automatic check(input bit condition, input string what);
    cases++;
    if (!condition) begin
      errors++;
      $display("ERROR t=%0t clock=%0d %s: %s", $realtime, cycle, section, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Clock-level monitor: this node's bit source, sample points, the fail-silent hold
  // ---------------------------------------------------------------------------------------------
  longint sample_points;
  longint dominant_clocks;
  bit node_transmit;
  int node_pattern_index;
  bit hold_on;
  longint hold_from;
  longint hold_clocks;
  int hold_violations;
  bit watch_release;
  longint first_idle_cycle;
  longint first_dominant_cycle;

  initial cycle = 0;
  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    if (u_harness.sample_point === 1'b1) begin
      sample_points++;
      // The bit-stream layer presents the next bit in the clock after the sample point
      if (node_transmit) begin
        tx_bit = NODE_PATTERN[node_pattern_index];
        tx_enable = 1'b1;
        node_pattern_index = (node_pattern_index + 1) % NODE_PATTERN_BITS;
      end else begin
        tx_bit = 1'b1;
        tx_enable = 1'b0;
      end
    end
    if (u_harness.can_tx === 1'b0) dominant_clocks++;
    if (watch_release) begin
      if ((u_harness.bus_idle === 1'b1) && (first_idle_cycle < 0)) first_idle_cycle = cycle;
      if ((u_harness.can_tx === 1'b0) && (first_dominant_cycle < 0)) first_dominant_cycle = cycle;
    end
    if (hold_on && (cycle >= hold_from)) begin
      hold_clocks++;
      if (u_harness.can_tx !== 1'b1) begin
        hold_violations++;
        if (hold_violations <= 5) begin
          check(1'b0, $sformatf(
                "o_can_tx %b while fail-silent (hold from clock %0d)", u_harness.can_tx, hold_from
                ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // SPI access (the harness's); with CRC frames on, every read checks the CRC the node returns
  // ---------------------------------------------------------------------------------------------
  task automatic write_reg(input logic [6:0] addr, input logic [7:0] value);
    u_harness.write_reg(addr, value);
  endtask

  task automatic read_reg(input logic [6:0] addr, output logic [7:0] value);
    u_harness.read_reg(addr, value);
  endtask

  task automatic expect_reg(input logic [6:0] addr, input logic [7:0] expected,
                            input logic [7:0] mask, input string what);
    logic [7:0] value;
    read_reg(addr, value);
    check((value & mask) == (expected & mask), $sformatf(
          "%s: register 0x%02h is 0x%02h, expected 0x%02h under mask 0x%02h",
          what,
          addr,
          value,
          expected,
          mask
          ));
  endtask

  function automatic logic [55:0] shadow_bytes(input timing_t timing, input mode_cfg_t mode_cfg);
    return {
      mode_cfg.sam,
      mode_cfg.mode,
      timing.sjw,
      timing.phase_seg2,
      timing.phase_seg1,
      timing.prop_seg,
      timing.prescaler
    };
  endfunction

  task automatic expect_set(input logic [6:0] addr, input timing_t timing,
                            input mode_cfg_t mode_cfg, input string what);
    logic [63:0] data;
    u_harness.spi_read(addr, SHADOW_FIELDS, data);
    check(data[55:0] == shadow_bytes(timing, mode_cfg), $sformatf(
          "%s: 0x%02h.. reads 0x%014h, expected 0x%014h",
          what,
          addr,
          data[55:0],
          shadow_bytes(
              timing, mode_cfg
          )
          ));
  endtask

  task automatic wait_clocks(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    node_transmit = 1'b0;
    hold_on = 1'b0;
    wait_clocks(RESET_CLOCKS);
    rst_n = 1'b1;
    u_harness.set_crc_frames(1'b0);
    wait_clocks(4);
  endtask

  // Waits for o_bus_idle, then the given number of bits more
  task automatic wait_idle(input int bit_clocks, input int extra_bits);
    int waited;
    waited = 0;
    while ((u_harness.bus_idle !== 1'b1) && (waited < IDLE_WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    check(u_harness.bus_idle === 1'b1, "the bus goes idle");
    wait_clocks(extra_bits * bit_clocks);
  endtask

  // Polls SHADOW_PENDING with gaps of two bits, so the poll frames leave bit ends free for the
  // commit; gives up after the given number of clocks
  task automatic wait_commit(input int bit_clocks, input int limit_clocks, output bit committed);
    logic [7:0] status;
    longint start;
    start = cycle;
    committed = 1'b0;
    while (cycle - start < limit_clocks) begin
      wait_clocks(2 * bit_clocks + 20);
      read_reg(ADDR_STATUS, status);
      if ((status & STATUS_PENDING_BIT) == 0) begin
        committed = 1'b1;
        break;
      end
    end
  endtask

  localparam int EV_SAMPLE_POINT = 0;
  localparam int EV_HARD_SYNC = 1;
  localparam int EV_TX_POINT = 2;
  localparam int EV_PIN_DOMINANT = 3;
  localparam int EVENT_WAIT_BITS = 4;
  localparam int PIN_WAIT_BITS = 2 * NODE_PATTERN_BITS;

  // Waits for the next o_hard_sync (or o_sample_point), at most a few bits
  task automatic wait_strobe(input bit want_hard_sync);
    wait_event(want_hard_sync ? EV_HARD_SYNC : EV_SAMPLE_POINT);
  endtask

  // Waits for the next clock with the event, at most a few bits
  task automatic wait_event(input int event_kind);
    int waited;
    int limit;
    bit seen;
    waited = 0;
    limit = ((event_kind == EV_PIN_DOMINANT) ? PIN_WAIT_BITS : EVENT_WAIT_BITS) * DEFAULT_BIT_CLOCKS;
    do begin
      @(negedge clk);
      waited++;
      case (event_kind)
        EV_SAMPLE_POINT: seen = (u_harness.sample_point === 1'b1);
        EV_HARD_SYNC: seen = (u_harness.hard_sync === 1'b1);
        EV_TX_POINT: seen = (u_harness.tx_point === 1'b1);
        default: seen = (u_harness.can_tx === 1'b0);
      endcase
    end while (!seen && (waited < limit));
    check(seen, $sformatf(
          "event %0d (sample point, hard sync, transmit point, pin dominant) seen", event_kind));
  endtask

  task automatic remote_frame(input int payload_bits, input int tail_bits);
    bit bits[$];
    u_remote.append_frame(bits, payload_bits, tail_bits);
    u_remote.drive_bits(bits, 0.0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Fault injection: a bit of a protected flop inverted by a force for one clock; after the
  // release the flop keeps the inverted value, as after an upset
  // ---------------------------------------------------------------------------------------------
  timing_t inject_timing;
  mode_cfg_t inject_mode;
  logic [FIELD_PARITY_W-1:0] inject_parity;
  timing_derived_t inject_derived;
  logic [DERIVED_PARITY_W-1:0] inject_derived_parity;

  task automatic inject(input int target, input int bit_index);
    case (target)
      T_ACTIVE: begin
        inject_timing = u_harness.u_dut.u_cfg.active_r;
        inject_timing[bit_index] = !inject_timing[bit_index];
        force u_harness.u_dut.u_cfg.active_r = inject_timing;
      end
      T_ACTIVE_MODE: begin
        inject_mode = u_harness.u_dut.u_cfg.active_mode_r;
        inject_mode[bit_index] = !inject_mode[bit_index];
        force u_harness.u_dut.u_cfg.active_mode_r = inject_mode;
      end
      T_FIELD_PARITY: begin
        inject_parity = u_harness.u_dut.u_cfg.field_parity_r;
        inject_parity[bit_index] = !inject_parity[bit_index];
        force u_harness.u_dut.u_cfg.field_parity_r = inject_parity;
      end
      T_DERIVED: begin
        inject_derived = u_harness.u_dut.u_cfg.derived_r;
        inject_derived[bit_index] = !inject_derived[bit_index];
        force u_harness.u_dut.u_cfg.derived_r = inject_derived;
      end
      T_DERIVED_PARITY: begin
        inject_derived_parity = u_harness.u_dut.u_cfg.derived_parity_r;
        inject_derived_parity[bit_index] = !inject_derived_parity[bit_index];
        force u_harness.u_dut.u_cfg.derived_parity_r = inject_derived_parity;
      end
      T_SHADOW: begin
        inject_timing = u_harness.u_dut.u_regs.shadow_r;
        inject_timing[bit_index] = !inject_timing[bit_index];
        force u_harness.u_dut.u_regs.shadow_r = inject_timing;
      end
      T_SHADOW_MODE: begin
        inject_mode = u_harness.u_dut.u_regs.shadow_mode_r;
        inject_mode[bit_index] = !inject_mode[bit_index];
        force u_harness.u_dut.u_regs.shadow_mode_r = inject_mode;
      end
      default: begin
        inject_parity = u_harness.u_dut.u_regs.shadow_parity_r;
        inject_parity[bit_index] = !inject_parity[bit_index];
        force u_harness.u_dut.u_regs.shadow_parity_r = inject_parity;
      end
    endcase
    @(negedge clk);
    case (target)
      T_ACTIVE: release u_harness.u_dut.u_cfg.active_r;
      T_ACTIVE_MODE: release u_harness.u_dut.u_cfg.active_mode_r;
      T_FIELD_PARITY: release u_harness.u_dut.u_cfg.field_parity_r;
      T_DERIVED: release u_harness.u_dut.u_cfg.derived_r;
      T_DERIVED_PARITY: release u_harness.u_dut.u_cfg.derived_parity_r;
      T_SHADOW: release u_harness.u_dut.u_regs.shadow_r;
      T_SHADOW_MODE: release u_harness.u_dut.u_regs.shadow_mode_r;
      default: release u_harness.u_dut.u_regs.shadow_parity_r;
    endcase
  endtask

  // Derived values of the default set with one bit inverted, from the package's definition
  function automatic timing_derived_t flipped_derived(input int bit_index);
    timing_derived_t derived;
    derived = timing_derive_const(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1,
                                  DEFAULT_PHASE_SEG2, DEFAULT_SJW);
    derived[bit_index] = !derived[bit_index];
    return derived;
  endfunction

  // The specification's limit of recovery: an active set whose sample clock lies beyond the bit
  // end takes no sample, so the bus-idle count stops and only reset helps. A count that stops at
  // idle (the upset on an idle bus) still lets the commit through.
  function automatic bit fault_samples(input int target, input int bit_index);
    timing_derived_t derived;
    if (target != T_DERIVED) return 1'b1;
    derived = flipped_derived(bit_index);
    return derived.sp_pos <= derived.bit_last;
  endfunction

  // Longest bit of the faulted node in clocks, a bound for the waits
  function automatic int fault_bit_clocks(input int target, input int bit_index);
    timing_derived_t derived;
    if (target != T_DERIVED) return DEFAULT_BIT_CLOCKS;
    derived = flipped_derived(bit_index);
    if (derived.bit_last < DEFAULT_BIT_CLOCKS - 1) return POSITION_SPAN;
    return int'(derived.bit_last) + 1;
  endfunction

  // Committed mode after an upset in the active mode flop
  function automatic logic [1:0] fault_mode(input int target, input int bit_index);
    mode_cfg_t mode_cfg;
    mode_cfg = MODE_CFG_RESET;
    if (target == T_ACTIVE_MODE) mode_cfg[bit_index] = !mode_cfg[bit_index];
    return mode_cfg.mode[1:0];
  endfunction

  bit verbose;
  int faults_injected;
  int faults_detected;
  int faults_in_transmission;
  int recovered_by_commit;
  int recovered_by_reset;
  int shadow_faults_refused;

  // Where an upset lands: a few bits into a remote frame that this node joins; on an idle bus
  // in the last clock of a bit; in the first dominant clock of this node alone on the bus
  localparam int IN_FRAME = 0;
  localparam int LATE_IN_BIT = 1;
  localparam int PIN_DOMINANT = 2;

  // One upset in the active configuration, with the checks of the fail-silent reaction
  task automatic fault_in_active(input int target, input int bit_index, input int trigger);
    longint inject_cycle;
    longint samples_at_inject;
    longint dominant_before;
    logic [7:0] value;
    bit committed;
    bit recoverable;
    bit samples_go_on;
    int bit_clocks;
    samples_go_on = fault_samples(target, bit_index);
    bit_clocks = fault_bit_clocks(target, bit_index);
    section = $sformatf("fault %s bit %0d", TARGET_NAMES[target], bit_index);
    if (verbose) $display("INFO clock %0d: %s", cycle, section);
    wait_idle(DEFAULT_BIT_CLOCKS, 1);
    u_harness.spi_write(ADDR_FLAGS, 4, {32'h0, FAULT_FLAG, ALL_FLAGS, 8'h00, ALL_FLAGS});
    check(u_harness.irq === 1'b0, "o_irq low before the upset");
    dominant_before = dominant_clocks;
    fork
      if (trigger == IN_FRAME) remote_frame(FRAME_PAYLOAD_BITS, FRAME_TAIL_BITS);
      begin
        case (trigger)
          IN_FRAME: begin
            // This node joins after the start of frame, then the upset lands a few bits in,
            // after a dominant sample so that the bus-idle count is low
            wait_strobe(1'b1);
            node_transmit = 1'b1;
            repeat (int'($urandom_range(3, 8))) wait_strobe(1'b0);
            while (u_harness.sampled_bit !== 1'b0) wait_strobe(1'b0);
            wait_clocks(int'($urandom_range(1, DEFAULT_BIT_CLOCKS)));
          end
          LATE_IN_BIT: begin
            // o_tx_point comes at position 1: this is the last clock of the bit
            wait_event(EV_TX_POINT);
            wait_clocks(DEFAULT_BIT_CLOCKS - 2);
          end
          default: begin
            // The first dominant clock of the pin arms the loop-delay measurement
            node_transmit = 1'b1;
            wait_event(EV_PIN_DOMINANT);
          end
        endcase
        faults_injected++;
        if (dominant_clocks > dominant_before) faults_in_transmission++;
        recoverable = samples_go_on || (u_harness.bus_idle === 1'b1);
        inject_cycle = cycle;
        samples_at_inject = sample_points;
        hold_from = inject_cycle + 2;
        hold_on = 1'b1;
        if (verbose) $display("INFO clock %0d: upset", cycle);
        inject(target, bit_index);
        // Now in clock f + 1: the flag is not yet readable; from f + 2 it raises o_irq
        check(u_harness.irq === 1'b0, "o_irq low in the clock after the upset");
        @(negedge clk);
        check(u_harness.irq === 1'b1, "o_irq high from the second clock after the upset");
        check(u_harness.mode === fault_mode(target, bit_index), $sformatf(
              "o_mode %0d after the upset, expected %0d",
              u_harness.mode,
              fault_mode(
                  target, bit_index
              )
              ));
      end
    join
    // Reception runs on where the corrupted timing reaches its sample clock
    if (samples_go_on) begin
      wait_clocks(2 * bit_clocks);
      check(sample_points > samples_at_inject, "sample points go on after the upset");
    end
    read_reg(ADDR_STATUS2, value);
    check(value[STATUS2_FAIL_SILENT] === 1'b1, "STATUS2.FAIL_SILENT set by the upset");
    if (value[STATUS2_FAIL_SILENT] === 1'b1) faults_detected++;
    expect_reg(ADDR_FLAGS2, FAULT_FLAG, FLAGS2_INTEGRITY, "CONFIG_FAULT flag alone in FLAGS2");
    // The flag rises once per fault: cleared, it stays clear while the mismatch persists
    write_reg(ADDR_FLAGS2, ALL_FLAGS);
    wait_clocks(4);
    check(u_harness.irq === 1'b0, "o_irq low after clearing CONFIG_FAULT");
    expect_reg(ADDR_FLAGS2, 8'h00, FLAGS2_INTEGRITY, "CONFIG_FAULT stays clear, fault present");
    expect_reg(ADDR_STATUS2, 8'h01, 8'h01, "still fail-silent after the clear");
    // Recovery: rewrite the shadow; the commit follows at the idle bit boundary
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, SHADOW_FIELDS, {
                        8'h0, shadow_bytes(DEFAULT_TIMING, MODE_CFG_RESET)});
    if (recoverable) begin
      // From here the hold lasts until the commit, which needs an idle bus: the first dominant
      // clock of o_can_tx must come after o_bus_idle
      hold_on = 1'b0;
      first_idle_cycle = -1;
      first_dominant_cycle = -1;
      watch_release = 1'b1;
      wait_commit(bit_clocks, 40 * bit_clocks + 4 * POSITION_SPAN, committed);
      check(committed, "a new commit follows the rewrite");
      expect_reg(ADDR_STATUS2, 8'h00, 8'h01, "FAIL_SILENT cleared by the accepted commit");
      expect_reg(ADDR_FLAGS, COMMITTED_FLAG, COMMITTED_FLAG | REFUSED_FLAG, "commit accepted");
      expect_set(ADDR_ACTIVE_PRESCALER, DEFAULT_TIMING, MODE_CFG_RESET, "active set recovered");
      check(u_harness.mode === 2'd0, "o_mode NORMAL again");
      recovered_by_commit++;
      wait_clocks(4 * DEFAULT_BIT_CLOCKS);
      watch_release = 1'b0;
      check(
          (first_dominant_cycle < 0) || ((first_idle_cycle >= 0)
            && (first_dominant_cycle > first_idle_cycle)),
          $sformatf(
          "o_can_tx dominant in clock %0d before the bus was idle (clock %0d)",
          first_dominant_cycle,
          first_idle_cycle
          ));
    end else begin
      wait_clocks(UNRECOVERABLE_WAIT_BITS * DEFAULT_BIT_CLOCKS);
      check(u_harness.bus_idle !== 1'b1, "the bus never reads idle without sample points");
      expect_reg(ADDR_STATUS, STATUS_PENDING_BIT, STATUS_PENDING_BIT, "no commit without samples");
      expect_reg(ADDR_STATUS2, 8'h01, 8'h01, "still fail-silent without a commit");
      hold_on = 1'b0;
      apply_reset();
      expect_reg(ADDR_STATUS2, STATUS2_RESET_VALUE, ALL_FLAGS, "reset clears FAIL_SILENT");
      expect_reg(ADDR_FLAGS2, 8'h00, ALL_FLAGS, "reset clears FLAGS2");
      write_reg(ADDR_IRQ_MASK2, FAULT_FLAG);
      recovered_by_reset++;
    end
    check(hold_violations == 0, $sformatf(
          "%0d clocks of o_can_tx dominant while fail-silent", hold_violations));
    hold_violations = 0;
    // This node drives its bits again
    dominant_before = dominant_clocks;
    node_transmit   = 1'b1;
    wait_clocks(NODE_PATTERN_BITS * DEFAULT_BIT_CLOCKS);
    node_transmit = 1'b0;
    check(dominant_clocks > dominant_before, "o_can_tx drives dominant bits after the recovery");
  endtask

  // One upset in the shadow: no fault, the set is refused at commit until it is rewritten
  task automatic fault_in_shadow(input int target, input int bit_index);
    int field;
    int other_field;
    logic [7:0] value;
    bit committed;
    logic [63:0] data;
    section = $sformatf("fault %s bit %0d", TARGET_NAMES[target], bit_index);
    wait_idle(DEFAULT_BIT_CLOCKS, 1);
    u_harness.spi_write(ADDR_FLAGS, 4, {32'h0, FAULT_FLAG, ALL_FLAGS, 8'h00, ALL_FLAGS});
    // The register address of the field that lost its parity, then another one to rewrite
    case (target)
      T_SHADOW: field = (SHADOW_FIELDS - 3) - bit_index / FIELD_W;
      T_SHADOW_MODE: field = (SHADOW_FIELDS - 1) - bit_index / FIELD_W;
      default: field = bit_index;
    endcase
    other_field = (field + 1) % SHADOW_FIELDS;
    faults_injected++;
    fork
      remote_frame(FRAME_PAYLOAD_BITS, FRAME_TAIL_BITS);
      begin
        wait_strobe(1'b1);
        node_transmit = 1'b1;
        repeat (int'($urandom_range(3, 8))) wait_strobe(1'b0);
        @(negedge clk);
        inject(target, bit_index);
        wait_clocks(2);
        check(u_harness.irq === 1'b0, "o_irq stays low after a shadow upset");
      end
    join
    node_transmit = 1'b0;
    read_reg(ADDR_STATUS, value);
    check((value & (STATUS_VALID_BIT | STATUS_PENDING_BIT)) == 0, $sformatf(
          "SHADOW_VALID clear and nothing pending after the upset, STATUS 0x%02h", value));
    if ((value & STATUS_VALID_BIT) == 0) faults_detected++;
    expect_reg(ADDR_STATUS2, 8'h00, 8'h01, "a shadow upset is no configuration fault");
    expect_reg(ADDR_FLAGS2, 8'h00, FAULT_FLAG, "no CONFIG_FAULT for a shadow upset");
    // Rewriting another field leaves the bad parity: the commit is refused
    data = {8'h0, shadow_bytes(DEFAULT_TIMING, MODE_CFG_RESET)};
    write_reg(ADDR_SHADOW_PRESCALER + 7'(other_field), data[8*other_field+:8]);
    wait_commit(DEFAULT_BIT_CLOCKS, 200 * DEFAULT_BIT_CLOCKS, committed);
    check(committed, "the commit of the upset shadow is decided");
    expect_reg(ADDR_FLAGS, REFUSED_FLAG, REFUSED_FLAG | COMMITTED_FLAG, "upset shadow refused");
    expect_reg(ADDR_CONFIG_REFUSED_COUNT, 8'(shadow_faults_refused + 1), ALL_FLAGS,
               "CONFIG_REFUSED_COUNT");
    shadow_faults_refused++;
    expect_set(ADDR_ACTIVE_PRESCALER, DEFAULT_TIMING, MODE_CFG_RESET, "active set unchanged");
    // The whole set rewritten carries good parity again
    u_harness.spi_write(ADDR_FLAGS, 1, {56'h0, ALL_FLAGS});
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, SHADOW_FIELDS, data);
    expect_reg(ADDR_STATUS, STATUS_VALID_BIT, STATUS_VALID_BIT, "SHADOW_VALID after the rewrite");
    wait_commit(DEFAULT_BIT_CLOCKS, 200 * DEFAULT_BIT_CLOCKS, committed);
    check(committed, "the rewritten shadow commits");
    expect_reg(ADDR_FLAGS, COMMITTED_FLAG, REFUSED_FLAG | COMMITTED_FLAG, "rewritten set accepted");
    recovered_by_commit++;
  endtask

  task automatic test_parity_faults();
    section = "parity setup";
    apply_reset();
    write_reg(ADDR_IRQ_MASK2, FAULT_FLAG);
    expect_reg(ADDR_STATUS2, STATUS2_RESET_VALUE, ALL_FLAGS, "STATUS2 after reset");
    for (int target = 0; target < NUM_TARGETS; target++) begin
      $display("SCENARIO upsets in %s, %0d bits, from clock %0d", TARGET_NAMES[target],
               TARGET_BITS[target], cycle);
      for (int bit_index = 0; bit_index < TARGET_BITS[target]; bit_index++) begin
        if (target < T_SHADOW) fault_in_active(target, bit_index, IN_FRAME);
        else fault_in_shadow(target, bit_index);
      end
    end
    // Directed: a mode upset to LOOPBACK_INTERNAL while the pin is dominant; a sample clock moved
    // beyond the bit end on an idle bus (the count stops at idle, so a commit still follows); a
    // bit end moved below the position (the 15-bit position wraps, the bit still reaches its
    // sample clock)
    section = "directed upsets";
    fault_in_active(T_ACTIVE_MODE, ACTIVE_MODE_BIT1, PIN_DOMINANT);
    fault_in_active(T_DERIVED, DERIVED_SP_POS_BIT4, PIN_DOMINANT);
    fault_in_active(T_DERIVED, DERIVED_BIT_LAST_BIT1, LATE_IN_BIT);
    $display("FIGURE tb_top_integrity parity_bits_injected=%0d detected=%0d target=%0d",
             faults_injected, faults_detected, faults_injected);
    $display("FIGURE tb_top_integrity upsets_during_transmission=%0d hold_clocks_checked=%0d",
             faults_in_transmission, hold_clocks);
    $display("FIGURE tb_top_integrity recovered_by_commit=%0d recovered_by_reset=%0d",
             recovered_by_commit, recovered_by_reset);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Configuration lock
  // ---------------------------------------------------------------------------------------------
  task automatic test_lock();
    localparam timing_t LOCKED_SET = '{
        prescaler: 8'd6,
        prop_seg: 8'd7,
        phase_seg1: 8'd5,
        phase_seg2: 8'd4,
        sjw: 8'd2
    };
    timing_t shadow_set;
    logic [7:0] value;
    logic [63:0] data;
    logic [127:0] miso_bits;
    bit committed;
    int lock_bit_clocks;
    int locked_writes;
    section = "lock";
    $display("SCENARIO configuration lock from clock %0d", cycle);
    apply_reset();
    // One frame sets LOCK and writes the shadow: the lock in force before the frame applies
    shadow_set = DEFAULT_TIMING;
    shadow_set.prescaler = 8'd4;
    lock_bit_clocks = (1 + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1 + DEFAULT_PHASE_SEG2) * 4;
    u_harness.spi_write(ADDR_CONTROL, 7, {
                        8'h0, 8'h04, 8'h02, 8'h00, 8'h10, 8'h00, 8'h00, CONTROL_LOCK_BIT});
    expect_reg(ADDR_CONTROL, CONTROL_LOCK_BIT, ALL_FLAGS, "LOCK reads back");
    expect_reg(ADDR_IRQ_MASK, 8'h10, ALL_FLAGS, "IRQ_MASK written with the lock");
    expect_reg(ADDR_IRQ_MASK2, LOCKED_FLAG, ALL_FLAGS, "IRQ_MASK2 written with the lock");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'h00, ALL_FLAGS, "the locking frame is no locked write");
    expect_reg(ADDR_FLAGS2, 8'h00, LOCKED_FLAG, "no LOCKED_WRITE for the locking frame");
    wait_commit(DEFAULT_BIT_CLOCKS, 200 * DEFAULT_BIT_CLOCKS, committed);
    check(committed, "the shadow written with the lock commits");
    expect_set(ADDR_ACTIVE_PRESCALER, shadow_set, MODE_CFG_RESET, "set written with the lock");
    check(u_harness.irq === 1'b1, "o_irq on CONFIG_COMMITTED");
    u_harness.spi_write(ADDR_FLAGS, 1, {56'h0, ALL_FLAGS});
    u_remote.set_bit_time_ns(real'(lock_bit_clocks * CLK_NS));
    locked_writes = 0;
    // A new timing set in the middle of a frame is ignored
    fork
      remote_frame(3 * FRAME_PAYLOAD_BITS, FRAME_TAIL_BITS);
      begin
        wait_clocks(6 * lock_bit_clocks);
        u_harness.spi_write(ADDR_SHADOW_PRESCALER, 5, {
                            16'h0, shadow_bytes(LOCKED_SET, MODE_CFG_RESET)});
        locked_writes++;
        check(u_harness.bus_idle !== 1'b1, "the locked write lands in the frame");
      end
    join
    wait_clocks(4);
    check(u_harness.irq === 1'b1, "o_irq on LOCKED_WRITE");
    expect_reg(ADDR_FLAGS2, LOCKED_FLAG, ALL_FLAGS, "LOCKED_WRITE after the mid-frame write");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'(locked_writes), ALL_FLAGS, "LOCKED_WRITE_COUNT");
    expect_reg(ADDR_STATUS, 8'h00, STATUS_PENDING_BIT, "nothing pending after a locked write");
    expect_set(ADDR_SHADOW_PRESCALER, shadow_set, MODE_CFG_RESET, "shadow after a locked write");
    wait_idle(lock_bit_clocks, BUS_IDLE_MARGIN_BITS);
    expect_set(ADDR_ACTIVE_PRESCALER, shadow_set, MODE_CFG_RESET, "active after 11 idle bits");
    expect_reg(ADDR_FLAGS, 8'h00, COMMITTED_FLAG | REFUSED_FLAG, "no commit after a locked write");
    // The same after idle, every byte of the shadow range alone, and the masks
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, 5, {16'h0, shadow_bytes(LOCKED_SET, MODE_CFG_RESET)
                        });
    locked_writes++;
    for (int field = 0; field < SHADOW_FIELDS; field++) begin
      write_reg(ADDR_SHADOW_PRESCALER + 7'(field), 8'h01);
      locked_writes++;
    end
    write_reg(ADDR_IRQ_MASK, 8'h7F);
    write_reg(ADDR_IRQ_MASK2, 8'h0F);
    locked_writes += 2;
    wait_clocks(BUS_IDLE_MARGIN_BITS * lock_bit_clocks);
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'(locked_writes), ALL_FLAGS, "one count per frame");
    expect_reg(ADDR_IRQ_MASK, 8'h10, ALL_FLAGS, "IRQ_MASK ignored while locked");
    expect_reg(ADDR_IRQ_MASK2, LOCKED_FLAG, ALL_FLAGS, "IRQ_MASK2 ignored while locked");
    expect_set(ADDR_SHADOW_PRESCALER, shadow_set, MODE_CFG_RESET, "shadow ignores locked bytes");
    expect_set(ADDR_ACTIVE_PRESCALER, shadow_set, MODE_CFG_RESET, "active set unchanged");
    expect_reg(ADDR_STATUS, 8'h00, STATUS_PENDING_BIT, "nothing pending while locked");
    // The unlocked bytes of a frame are applied: FLAGS cleared; the LOCKED_WRITE event of the
    // same frame wins over the clearing write to FLAGS2
    u_harness.spi_write(ADDR_FLAGS, 1, {56'h0, ALL_FLAGS});
    @(negedge clk);
    u_harness.u_spi.frame_bits({8'h80 | 8'(ADDR_FLAGS), 4'h5, 116'h0}, 12, miso_bits);
    expect_reg(ADDR_FLAGS, DROPPED_FLAG, DROPPED_FLAG, "a dropped frame sets SPI_DROPPED");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'(locked_writes), ALL_FLAGS, "a dropped frame: no count");
    u_harness.spi_write(ADDR_FLAGS, 4, {32'h0, 8'h0F, ALL_FLAGS, 8'h7F, ALL_FLAGS});
    locked_writes++;
    expect_reg(ADDR_FLAGS, 8'h00, ALL_FLAGS, "FLAGS cleared by a frame with locked bytes");
    expect_reg(ADDR_FLAGS2, LOCKED_FLAG, ALL_FLAGS, "the locked write of the frame wins");
    expect_reg(ADDR_IRQ_MASK, 8'h10, ALL_FLAGS, "IRQ_MASK kept in a mixed frame");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'(locked_writes), ALL_FLAGS, "mixed frame counted once");
    write_reg(ADDR_FLAGS2, ALL_FLAGS);
    expect_reg(ADDR_FLAGS2, 8'h00, ALL_FLAGS, "FLAGS2 cleared while locked");
    wait_clocks(4);
    check(u_harness.irq === 1'b0, "o_irq low after the flags are cleared");
    // Writing 0 to LOCK does nothing; CLEAR_COUNTERS works while locked
    write_reg(ADDR_CONTROL, 8'h00);
    expect_reg(ADDR_CONTROL, CONTROL_LOCK_BIT, ALL_FLAGS, "LOCK stays after writing 0");
    write_reg(ADDR_CONTROL, CONTROL_CLEAR_BIT);
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'h00, ALL_FLAGS, "CLEAR_COUNTERS while locked");
    expect_reg(ADDR_CONTROL, CONTROL_LOCK_BIT, ALL_FLAGS, "LOCK after CLEAR_COUNTERS");
    $display("FIGURE tb_top_integrity locked_write_frames=%0d", locked_writes);
    // Reset unlocks
    apply_reset();
    u_remote.set_bit_time_ns(real'(DEFAULT_BIT_CLOCKS * CLK_NS));
    expect_reg(ADDR_CONTROL, 8'h00, ALL_FLAGS, "reset clears LOCK");
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, 5, {16'h0, shadow_bytes(LOCKED_SET, MODE_CFG_RESET)
                        });
    wait_commit(DEFAULT_BIT_CLOCKS, 200 * DEFAULT_BIT_CLOCKS, committed);
    check(committed, "the set commits after reset");
    expect_set(ADDR_ACTIVE_PRESCALER, LOCKED_SET, MODE_CFG_RESET, "active set after unlock");
    expect_reg(ADDR_LOCKED_WRITE_COUNT, 8'h00, ALL_FLAGS, "no locked write after reset");
    read_reg(ADDR_FLAGS2, value);
    check(value == 8'h00, "FLAGS2 clear after the unlocked write");
  endtask

  // ---------------------------------------------------------------------------------------------
  // CRC-8 frames
  // ---------------------------------------------------------------------------------------------
  int crc_corrupted_frames;
  int crc_errors_expected;
  int crc_drops_expected;

  function automatic logic [7:0] crc_over(input logic [7:0] cmd, input int num_bytes,
                                          input logic [63:0] data);
    logic [7:0] crc;
    crc = u_harness.u_spi.crc8_byte(u_harness.u_spi.CRC8_INIT, cmd);
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      crc = u_harness.u_spi.crc8_byte(crc, data[8*byte_index+:8]);
    end
    return crc;
  endfunction

  // Outcome of a CRC write frame after a flip or a cut, by the drop rules of the specification:
  // 0 applied, 1 CRC error, 2 dropped, 3 a legal read (no effect)
  function automatic int crc_write_outcome(input logic [6:0] addr, input int num_bytes,
                                           input logic [63:0] data, input int flip_bit,
                                           input int sent_bytes);
    logic [7:0] frame_bytes[10];
    logic [7:0] crc;
    int count;
    frame_bytes[0] = {1'b1, addr};
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      frame_bytes[1+byte_index] = data[8*byte_index+:8];
    end
    frame_bytes[num_bytes+1] = crc_over(frame_bytes[0], num_bytes, data);
    count = (sent_bytes < 0) ? num_bytes + 2 : sent_bytes;
    if (flip_bit >= 0)
      frame_bytes[flip_bit/8][7-flip_bit%8] = !frame_bytes[flip_bit/8][7-flip_bit%8];
    if (count < 2) return 2;
    if (!frame_bytes[0][7]) begin
      if ((frame_bytes[1] >= 1) && (frame_bytes[1] <= 8) && (count - 1 == frame_bytes[1] + 1)) begin
        return 3;
      end
      return 2;
    end
    crc = u_harness.u_spi.CRC8_INIT;
    for (int byte_index = 0; byte_index < count; byte_index++) begin
      crc = u_harness.u_spi.crc8_byte(crc, frame_bytes[byte_index]);
    end
    if (crc != 8'h00) return 1;
    if ((count - 2 < 1) || (count - 2 > DEFAULT_SPI_MAX_BYTES)) return 2;
    return 0;
  endfunction

  task automatic corrupted_write(input logic [6:0] addr, input int num_bytes,
                                 input logic [63:0] data, input int flip_bit, input int sent_bytes);
    int outcome;
    outcome = crc_write_outcome(addr, num_bytes, data, flip_bit, sent_bytes);
    check(outcome != 0, "a corrupted frame the model would apply is not used");
    crc_corrupted_frames++;
    if (outcome == 1) crc_errors_expected++;
    if (outcome == 2) crc_drops_expected++;
    @(negedge clk);
    u_harness.u_spi.write_frame_crc(addr, num_bytes, data, flip_bit, sent_bytes);
  endtask

  task automatic test_crc();
    localparam timing_t CRC_SET = '{
        prescaler: 8'd4,
        prop_seg: 8'd9,
        phase_seg1: 8'd5,
        phase_seg2: 8'd4,
        sjw: 8'd3
    };
    localparam timing_t OTHER_SET = '{
        prescaler: 8'd9,
        prop_seg: 8'd9,
        phase_seg1: 8'd9,
        phase_seg2: 8'd9,
        sjw: 8'd9
    };
    logic [63:0] data;
    logic [7:0] crc_byte;
    logic [7:0] value;
    bit crc_ok;
    bit committed;
    int crc_bit_clocks;
    section = "CRC";
    $display("SCENARIO CRC frames from clock %0d", cycle);
    apply_reset();
    write_reg(ADDR_IRQ_MASK2, CRC_ERROR_FLAG);
    // The write that turns CRC on is checked by the rule at its start: plain
    write_reg(ADDR_CONTROL, CONTROL_CRC_BIT);
    u_harness.set_crc_frames(1'b1);
    expect_reg(ADDR_CONTROL, CONTROL_CRC_BIT, ALL_FLAGS, "SPI_CRC_EN reads back");
    // The specification's worked example: read ID, LEN 1, returns 5C and CRC 44
    @(negedge clk);
    u_harness.u_spi.read_frame_crc(ADDR_ID, 8'd1, 2, data, crc_byte, crc_ok);
    check((data[7:0] == ID_VALUE) && (crc_byte == 8'h44) && crc_ok, $sformatf(
          "read ID with CRC gives %02h %02h, expected 5C 44", data[7:0], crc_byte));
    // Configure the node over CRC frames
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, SHADOW_FIELDS, {
                        8'h0, shadow_bytes(CRC_SET, MODE_CFG_RESET)});
    wait_commit(DEFAULT_BIT_CLOCKS, 200 * DEFAULT_BIT_CLOCKS, committed);
    check(committed, "the set written with CRC commits");
    expect_set(ADDR_ACTIVE_PRESCALER, CRC_SET, MODE_CFG_RESET, "active set written with CRC");
    expect_set(ADDR_SHADOW_PRESCALER, CRC_SET, MODE_CFG_RESET, "shadow written with CRC");
    crc_bit_clocks = (1 + 9 + 5 + 4) * 4;
    u_harness.spi_write(ADDR_FLAGS, 1, {56'h0, ALL_FLAGS});
    // Every single-bit error of a shadow write, then every cut
    crc_corrupted_frames = 0;
    crc_errors_expected = 0;
    crc_drops_expected = 0;
    data = {16'h0, shadow_bytes(OTHER_SET, MODE_CFG_RESET)};
    for (int flip_bit = 0; flip_bit < 8 * (5 + 2); flip_bit++) begin
      corrupted_write(ADDR_SHADOW_PRESCALER, 5, data, flip_bit, -1);
    end
    for (int sent_bytes = 0; sent_bytes < 5 + 2; sent_bytes++) begin
      if (crc_write_outcome(ADDR_SHADOW_PRESCALER, 5, data, -1, sent_bytes) != 0) begin
        corrupted_write(ADDR_SHADOW_PRESCALER, 5, data, -1, sent_bytes);
      end
    end
    // A frame without CRC is read as one whose last byte is the CRC
    value = crc_over(8'h80 | 8'(ADDR_SHADOW_PRESCALER), 0, '0) ^ 8'h5A;
    @(negedge clk);
    u_harness.u_spi.write_regs(ADDR_SHADOW_PRESCALER, 1, {56'h0, value});
    crc_corrupted_frames++;
    crc_errors_expected++;
    wait_clocks(BUS_IDLE_MARGIN_BITS * crc_bit_clocks);
    check(u_harness.irq === 1'b1, "o_irq on SPI_CRC_ERROR");
    expect_reg(ADDR_FLAGS2, CRC_ERROR_FLAG, ALL_FLAGS, "SPI_CRC_ERROR flag");
    expect_reg(ADDR_SPI_CRC_ERROR_COUNT, 8'(crc_errors_expected), ALL_FLAGS, "CRC error count");
    expect_reg(ADDR_SPI_DROP_COUNT, 8'(crc_drops_expected), ALL_FLAGS, "drop count");
    expect_reg(ADDR_STATUS, 8'h00, STATUS_PENDING_BIT, "nothing pending after corrupted writes");
    expect_reg(ADDR_FLAGS, 8'h00, COMMITTED_FLAG | REFUSED_FLAG, "no commit after them");
    expect_set(ADDR_SHADOW_PRESCALER, CRC_SET, MODE_CFG_RESET, "shadow after corrupted writes");
    expect_set(ADDR_ACTIVE_PRESCALER, CRC_SET, MODE_CFG_RESET, "active after corrupted writes");
    $display("FIGURE tb_top_integrity crc_corrupted_frames=%0d crc_errors=%0d drops=%0d applied=0",
             crc_corrupted_frames, crc_errors_expected, crc_drops_expected);
    write_reg(ADDR_FLAGS2, ALL_FLAGS);
    wait_clocks(4);
    check(u_harness.irq === 1'b0, "o_irq low after clearing SPI_CRC_ERROR");
    // CRC off again: the frame that clears the bit is still a CRC frame; the next is plain
    write_reg(ADDR_CONTROL, 8'h00);
    u_harness.set_crc_frames(1'b0);
    expect_reg(ADDR_CONTROL, 8'h00, ALL_FLAGS, "SPI_CRC_EN cleared");
    u_harness.spi_write(ADDR_SHADOW_PRESCALER, 5, {
                        16'h0, shadow_bytes(DEFAULT_TIMING, MODE_CFG_RESET)});
    wait_commit(crc_bit_clocks, 200 * crc_bit_clocks, committed);
    check(committed, "a plain write commits with CRC off");
    expect_set(ADDR_ACTIVE_PRESCALER, DEFAULT_TIMING, MODE_CFG_RESET, "plain write after CRC off");
    expect_reg(ADDR_SPI_CRC_ERROR_COUNT, 8'(crc_errors_expected), ALL_FLAGS, "no new CRC error");
    $display("FIGURE tb_top_integrity crc_reads_checked=%0d", u_harness.crc_reads_checked);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    u_harness.u_spi.set_seed(seed);
    cases = 0;
    errors = 0;
    sample_points = 0;
    dominant_clocks = 0;
    watch_release = 1'b0;
    first_idle_cycle = -1;
    first_dominant_cycle = -1;
    node_transmit = 1'b0;
    node_pattern_index = 0;
    hold_on = 1'b0;
    hold_from = 0;
    hold_clocks = 0;
    hold_violations = 0;
    u_harness.set_crc_frames(1'b0);
    faults_injected = 0;
    faults_detected = 0;
    faults_in_transmission = 0;
    recovered_by_commit = 0;
    recovered_by_reset = 0;
    shadow_faults_refused = 0;
    tx_bit = 1'b1;
    tx_enable = 1'b0;
    u_remote.set_bit_time_ns(real'(DEFAULT_BIT_CLOCKS * CLK_NS));
    rst_n = 1'b0;  // from power-up: the flops start from random values
    apply_reset();
    // After the models' own start-up values; nothing moves on the bus during reset
    u_harness.set_remote_cable(0, 0.0);
    u_harness.set_dut_cable(real'(CABLE_NS));
    test_lock();
    test_crc();
    test_parity_faults();
    // Every CRC-checked read is a case of its own
    cases += u_harness.crc_reads_checked;
    errors += u_harness.crc_read_failures;
    $display("RESULT tb_top_integrity cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_integrity: %0d errors", errors);
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_top_integrity: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Assertions at the pins
  a_can_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(u_harness.can_tx))
  else $error("o_can_tx unknown");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({u_harness.irq, u_harness.mode}))
  else $error("o_irq or o_mode unknown");

  a_no_sync_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
