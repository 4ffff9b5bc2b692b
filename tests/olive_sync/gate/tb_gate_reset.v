// Gate-level reset check of the synthesized olive_sync_top netlist, started with every flop unknown.
// Reset with idle inputs must give the specified reset values on every output; afterwards no output
// may be unknown, the idle bit timing must follow the default parameters, and a dominant bit after
// bus idle must hard-sync and be sampled dominant, then recessive again.
`timescale 1ns / 1ps
module tb_gate_reset;

  // A slow clock: the unit-delay cell models settle every path well within one cycle
  localparam integer CLOCK_PERIOD_NS = 400;
  localparam integer HALF_PERIOD_NS = CLOCK_PERIOD_NS / 2;

  // Default timing of the specification (Parameters)
  localparam integer PRESCALER = 5;
  localparam integer PROP_SEG = 8;
  localparam integer PHASE_SEG1 = 4;
  localparam integer PHASE_SEG2 = 3;
  localparam integer SYNC_SEG_TQ = 1;
  localparam integer BIT_CLOCKS = (SYNC_SEG_TQ + PROP_SEG + PHASE_SEG1 + PHASE_SEG2) * PRESCALER;
  localparam integer SP_CLOCKS = (SYNC_SEG_TQ + PROP_SEG + PHASE_SEG1) * PRESCALER;
  localparam integer SYNC_DEPTH = 2;

  // Strobe latency: a strobe flop is high in the clock after the one it describes
  localparam integer STROBE_LATENCY = 1;
  // Pin edge to o_hard_sync, counted in rising edges with the first edge that samples the pin as
  // edge 1: the synchronizer output shows the level after edge S, rx_level P + 1 clocks later
  // (Receive path), and the hard-sync strobe one clock after the edge clock
  localparam integer FIRST_SAMPLING_EDGE = 1;
  localparam integer FILTER_OUTPUT_FLOP = 1;
  localparam integer PIN_TO_HARD_SYNC_EDGES = SYNC_DEPTH + PRESCALER + FILTER_OUTPUT_FLOP
      + STROBE_LATENCY;

  // Bus monitor thresholds (Bus monitor)
  localparam integer HS_ENABLE_SAMPLES = 10;
  localparam integer BUS_IDLE_SAMPLES = 11;

  // Idle levels of the inputs (Clock, reset and latencies)
  localparam RECESSIVE = 1'b1;
  localparam DOMINANT = 1'b0;
  localparam SCLK_IDLE = 1'b0;
  localparam CS_N_IDLE = 1'b1;
  localparam MOSI_IDLE = 1'b0;
  localparam TX_BIT_IDLE = RECESSIVE;
  localparam TX_ENABLE_IDLE = 1'b0;

  // Reset values of the outputs (port table)
  localparam CAN_TX_RESET = 1'b1;
  localparam SPI_MISO_RESET = 1'b0;
  localparam SPI_MISO_OE_RESET = 1'b0;
  localparam TX_POINT_RESET = 1'b0;
  localparam SAMPLE_POINT_RESET = 1'b0;
  localparam SAMPLED_BIT_RESET = 1'b1;
  localparam BIT_ERROR_RESET = 1'b0;
  localparam HARD_SYNC_RESET = 1'b0;
  localparam RESYNC_RESET = 1'b0;
  localparam BUS_IDLE_RESET = 1'b0;
  localparam HS_ENABLED_RESET = 1'b0;
  localparam IRQ_RESET = 1'b0;
  localparam [1:0] MODE_RESET = 2'b00;

  localparam integer RESET_CLOCKS = 4;
  // Recessive bits before each dominant pulse: at least the 11 of bus idle
  localparam integer IDLE_BITS = 13;
  // The dominant pulse lasts one bit: it covers the sample point of the hard-synced bit only
  localparam integer PULSE_CLOCKS = BIT_CLOCKS;
  // Pin edge offsets after a sample point: the edge clock falls after the sample point (a new
  // bit) and well before it (a restart of the bit)
  localparam integer PULSES = 2;
  localparam integer OFFSET_AFTER_SP = 2;
  localparam integer OFFSET_BEFORE_SP = 30;
  localparam integer WAIT_SAMPLE_CLOCKS = 3 * BIT_CLOCKS;
  localparam integer WATCHDOG_CLOCKS = (PULSES + 2) * (IDLE_BITS + 2) * BIT_CLOCKS;

  reg clk;
  reg rst_n;
  reg can_rx;
  wire can_tx;
  wire spi_miso;
  wire spi_miso_oe;
  wire tx_point;
  wire sample_point;
  wire sampled_bit;
  wire bit_error;
  wire hard_sync;
  wire resync;
  wire bus_idle;
  wire hs_enabled;
  wire irq;
  wire [1:0] mode;

  olive_sync_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_can_rx      (can_rx),
      .o_can_tx      (can_tx),
      .i_spi_sclk    (SCLK_IDLE),
      .i_spi_cs_n    (CS_N_IDLE),
      .i_spi_mosi    (MOSI_IDLE),
      .o_spi_miso    (spi_miso),
      .o_spi_miso_oe (spi_miso_oe),
      .i_tx_bit      (TX_BIT_IDLE),
      .i_tx_enable   (TX_ENABLE_IDLE),
      .o_tx_point    (tx_point),
      .o_sample_point(sample_point),
      .o_sampled_bit (sampled_bit),
      .o_bit_error   (bit_error),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_bus_idle    (bus_idle),
      .o_hs_enabled  (hs_enabled),
      .o_irq         (irq),
      .o_mode        (mode)
  );

  wire [13:0] outputs = {
    can_tx,
    spi_miso,
    spi_miso_oe,
    tx_point,
    sample_point,
    sampled_bit,
    bit_error,
    hard_sync,
    resync,
    bus_idle,
    hs_enabled,
    irq,
    mode
  };
  localparam [13:0] OUTPUTS_RESET = {
    CAN_TX_RESET,
    SPI_MISO_RESET,
    SPI_MISO_OE_RESET,
    TX_POINT_RESET,
    SAMPLE_POINT_RESET,
    SAMPLED_BIT_RESET,
    BIT_ERROR_RESET,
    HARD_SYNC_RESET,
    RESYNC_RESET,
    BUS_IDLE_RESET,
    HS_ENABLED_RESET,
    IRQ_RESET,
    MODE_RESET
  };

  integer errors;
  integer cases;
  integer edges;
  integer watchdog_clocks;
  reg released;

  // Reference state of the bus monitor and of the strobe order
  integer recessive_run;
  reg expect_dominant_sample;
  reg last_was_tx_point;
  integer sample_points;
  integer tx_points;
  integer hard_syncs;
  integer hard_sync_edge;
  integer dominant_sample_edge;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  always @(posedge clk) begin
    edges = edges + 1;
    watchdog_clocks = watchdog_clocks + 1;
    if (watchdog_clocks > WATCHDOG_CLOCKS) begin
      $display("ERROR watchdog expired after %0d clocks", watchdog_clocks);
      $fatal(1, "tb_gate_reset: watchdog expired");
    end
  end

  task fail(input [8*96-1:0] what);
    begin
      errors = errors + 1;
      $display("ERROR %0s at edge %0d (%0t)", what, edges, $time);
    end
  endtask

  task check_level(input [8*24-1:0] name, input actual, input expected);
    begin
      cases = cases + 1;
      if (actual !== expected) begin
        errors = errors + 1;
        $display("ERROR %0s is %b, expected %b at edge %0d (%0t)", name, actual, expected, edges,
                 $time);
      end
    end
  endtask

  // Every check runs in the middle of the clock, after the outputs of the last edge settled
  always @(negedge clk) begin
    if (released) begin
      cases = cases + 1;
      if ((^outputs) === 1'bx) begin
        errors = errors + 1;
        $display("ERROR unknown output after reset: %b at edge %0d (%0t)", outputs, edges, $time);
      end
      // Nothing transmits and no SPI frame runs: these stay at their reset values throughout
      check_level("o_can_tx", can_tx, CAN_TX_RESET);
      check_level("o_spi_miso", spi_miso, SPI_MISO_RESET);
      check_level("o_spi_miso_oe", spi_miso_oe, SPI_MISO_OE_RESET);
      check_level("o_bit_error", bit_error, BIT_ERROR_RESET);
      check_level("o_irq", irq, IRQ_RESET);
      // No configuration is written: the mode stays NORMAL
      if (mode !== MODE_RESET) begin
        errors = errors + 1;
        $display("ERROR o_mode is %b, expected %b at edge %0d (%0t)", mode, MODE_RESET, edges,
                 $time);
      end
      // Every edge in this test is eligible with hard sync enabled: a hard sync, never a resync
      check_level("o_resync", resync, RESYNC_RESET);
      if (hard_sync === 1'b1) begin
        hard_syncs = hard_syncs + 1;
        hard_sync_edge = edges;
      end
      // Transmit points and sample points strictly alternate
      if (tx_point === 1'b1) begin
        tx_points = tx_points + 1;
        cases = cases + 1;
        if (last_was_tx_point) fail("two transmit points without a sample point between");
        last_was_tx_point = 1'b1;
      end
      if (sample_point === 1'b1) begin
        sample_points = sample_points + 1;
        cases = cases + 1;
        if (!last_was_tx_point) fail("two sample points without a transmit point between");
        last_was_tx_point = 1'b0;
        if (expect_dominant_sample) begin
          check_level("o_sampled_bit", sampled_bit, DOMINANT);
          recessive_run = 0;
          expect_dominant_sample = 1'b0;
          dominant_sample_edge = edges;
        end else begin
          check_level("o_sampled_bit", sampled_bit, RECESSIVE);
          if (recessive_run < BUS_IDLE_SAMPLES) recessive_run = recessive_run + 1;
        end
      end
      // The bus monitor levels change with the sample point and hold between sample points
      check_level("o_hs_enabled", hs_enabled, (recessive_run >= HS_ENABLE_SAMPLES));
      check_level("o_bus_idle", bus_idle, (recessive_run >= BUS_IDLE_SAMPLES));
    end
  end

  // Waits for the next o_sample_point seen in the middle of a clock
  task wait_sample_point;
    integer waited;
    begin
      waited = 0;
      @(negedge clk);
      while ((sample_point !== 1'b1) && (waited < WAIT_SAMPLE_CLOCKS)) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (sample_point !== 1'b1) fail("no sample point");
    end
  endtask

  // Idle timing after reset: the first clock after reset is position 0, so o_tx_point is high
  // after the first edge and every N clocks after, o_sample_point SP clocks after each of them
  task check_idle_schedule;
    integer bit_index;
    integer position;
    reg expect_tx;
    reg expect_sample;
    begin
      for (bit_index = 0; bit_index < IDLE_BITS; bit_index = bit_index + 1) begin
        for (position = 0; position < BIT_CLOCKS; position = position + 1) begin
          @(negedge clk);
          expect_tx = (position == 0);
          expect_sample = (position == SP_CLOCKS);
          check_level("o_tx_point", tx_point, expect_tx);
          check_level("o_sample_point", sample_point, expect_sample);
        end
      end
    end
  endtask

  // One dominant bit on the pin, its falling edge offset clocks after a sample point
  task dominant_pulse(input integer offset);
    integer fall_edge;
    integer start_syncs;
    integer pin_to_hard_sync;
    integer recessive_sample_edge;
    begin
      wait_sample_point;
      repeat (offset) @(negedge clk);
      start_syncs = hard_syncs;
      expect_dominant_sample = 1'b1;
      can_rx = DOMINANT;
      // The next rising edge is the first that samples the pin
      fall_edge = edges + 1;
      repeat (PULSE_CLOCKS) @(negedge clk);
      can_rx = RECESSIVE;
      // The dominant sample comes within this bit; wait for the next, recessive one
      while (expect_dominant_sample && (edges - fall_edge < WAIT_SAMPLE_CLOCKS)) @(negedge clk);
      if (expect_dominant_sample) fail("no dominant sample after the pulse");
      wait_sample_point;
      recessive_sample_edge = edges;
      cases = cases + 1;
      if (hard_syncs != start_syncs + 1) begin
        errors = errors + 1;
        $display("ERROR %0d hard syncs for one dominant pulse", hard_syncs - start_syncs);
      end else begin
        pin_to_hard_sync = hard_sync_edge - fall_edge + FIRST_SAMPLING_EDGE;
        $display("PULSE offset=%0d pin_to_hard_sync=%0d edges hard_sync_to_sample_point=%0d",
                 offset, pin_to_hard_sync, dominant_sample_edge - hard_sync_edge);
        cases = cases + 2;
        if (pin_to_hard_sync != PIN_TO_HARD_SYNC_EDGES) begin
          errors = errors + 1;
          $display("ERROR pin edge to o_hard_sync %0d edges, expected %0d", pin_to_hard_sync,
                   PIN_TO_HARD_SYNC_EDGES);
        end
        // After a hard sync the sample clock is exactly SP clocks after the edge clock
        if (dominant_sample_edge - hard_sync_edge != SP_CLOCKS) begin
          errors = errors + 1;
          $display("ERROR o_hard_sync to the dominant o_sample_point %0d clocks, expected %0d",
                   dominant_sample_edge - hard_sync_edge, SP_CLOCKS);
        end
      end
      // The recessive sample after the dominant one is one bit later
      cases = cases + 1;
      if (recessive_sample_edge - dominant_sample_edge != BIT_CLOCKS) begin
        errors = errors + 1;
        $display("ERROR sample points %0d clocks apart after the pulse, expected %0d",
                 recessive_sample_edge - dominant_sample_edge, BIT_CLOCKS);
      end
    end
  endtask

  integer pulse;
  initial begin
    errors = 0;
    cases = 0;
    edges = 0;
    watchdog_clocks = 0;
    released = 1'b0;
    recessive_run = 0;
    expect_dominant_sample = 1'b0;
    last_was_tx_point = 1'b0;
    sample_points = 0;
    tx_points = 0;
    hard_syncs = 0;
    hard_sync_edge = 0;
    dominant_sample_edge = 0;
    // Idle inputs and reset from the first instant; every flop starts unknown
    rst_n = 1'b0;
    can_rx = RECESSIVE;
    repeat (RESET_CLOCKS) begin
      @(negedge clk);
      cases = cases + 1;
      if (outputs !== OUTPUTS_RESET) begin
        errors = errors + 1;
        $display("ERROR outputs in reset %b, expected %b at edge %0d", outputs, OUTPUTS_RESET,
                 edges);
      end
    end
    // Release in the middle of a clock; the next rising edge is the first out of reset
    rst_n = 1'b1;
    released = 1'b1;
    edges = 0;
    check_idle_schedule;
    for (pulse = 0; pulse < PULSES; pulse = pulse + 1) begin
      dominant_pulse((pulse == 0) ? OFFSET_AFTER_SP : OFFSET_BEFORE_SP);
      repeat (IDLE_BITS) wait_sample_point;
    end
    $display("RESULT tb_gate_reset cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_gate_reset failed");
  end

endmodule
