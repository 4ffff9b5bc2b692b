// Commit and SPI busy at the top level: a shadow write followed at once by a slow SPI frame does
// not commit while that frame is in progress, and commits at the first bit end after CS_n rises.
// Also an illegal mode refused after the frame, and a reset inside the frame that cancels the
// pending write. The bus is idle throughout; the committed mode is watched on o_mode every clock.
`timescale 1ns / 1ps
module tb_mut_top_commit_busy;
  import olive_sync_pkg::*;

  localparam real HALF_CLOCK_NS = 12.5;
  localparam int RESET_CLOCKS = 4;
  localparam int WATCHDOG_CLOCKS = 1_000_000;
  // Default timing: 16 quanta of 5 clocks
  localparam int BIT_CLOCKS = (1 + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1 + DEFAULT_PHASE_SEG2) *
      DEFAULT_PRESCALER;
  // Bus idle after 11 recessive sample values, from reset
  localparam int IDLE_BITS = 11;
  localparam int IDLE_LIMIT_CLOCKS = (IDLE_BITS + 1) * BIT_CLOCKS;
  // From the CS_n rise at the pin: S = 2 synchronizer clocks until the rise is seen, busy low from
  // the next clock, the first bit end at most N - 1 clocks later, o_mode one clock after the commit
  localparam int SYNC_CLOCKS = 2;
  localparam int COMMIT_LIMIT_CLOCKS = SYNC_CLOCKS + 1 + BIT_CLOCKS + 1;
  // After the CS_n rise at the pin busy still holds up to the clock in which the rise is seen
  localparam int HOLD_AFTER_RISE_CLOCKS = SYNC_CLOCKS + 1;
  // A held frame: a one-byte read at a slow SCLK, 16 half periods of this many ns
  localparam int HOLD_HALF_MIN_NS = 400;
  localparam int HOLD_HALF_SPAN_NS = 1100;
  localparam int SPI_HALF_NS = 100;
  localparam int RANDOM_CASES = 12;
  localparam int NO_COMMIT_WAIT_BITS = 3;
  localparam logic [7:0] FLAGS_CLEAR_ALL = 8'hFF;
  localparam logic [7:0] MODE_CODE_ILLEGAL_MIN = 8'd4;
  // SPI edges a quarter clock off the clock edges, so that no input changes on a sampling edge
  localparam real SPI_OFFSET_NS = 6.25;

  logic clk;
  logic rst_n;
  logic can_tx;
  logic spi_sclk;
  logic spi_cs_n;
  logic spi_mosi;
  logic spi_miso;
  logic spi_miso_oe;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic bit_error;
  logic hard_sync;
  logic resync;
  logic bus_idle;
  logic hs_enabled;
  logic irq;
  op_mode_e mode;

  int unsigned seed;
  int unsigned rng_state;
  longint cycle;
  int cases;
  int errors;
  int held_frames;
  int commit_latency_max;
  int commit_latency_min;

  // Checker state: the mode the bench expects and whether a frame holds the commit off
  op_mode_e expected_mode;
  bit hold_active;
  int clocks_since_cs_rise;
  logic rst_n_q;
  op_mode_e mode_q;
  int mode_changes;
  longint last_change_cycle;

  initial clk = 1'b0;
  always #(HALF_CLOCK_NS * 1ns) clk = ~clk;

  olive_sync_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_can_rx      (can_tx),
      .o_can_tx      (can_tx),
      .i_spi_sclk    (spi_sclk),
      .i_spi_cs_n    (spi_cs_n),
      .i_spi_mosi    (spi_mosi),
      .o_spi_miso    (spi_miso),
      .o_spi_miso_oe (spi_miso_oe),
      .i_tx_bit      (RECESSIVE),
      .i_tx_enable   (1'b0),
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

  olive_sync_tb_spi_master u_spi (
      .o_sclk(spi_sclk),
      .o_cs_n(spi_cs_n),
      .o_mosi(spi_mosi),
      .i_miso(spi_miso)
  );

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle=%0d %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    cases++;
    if (!ok) fail(what);
  endtask

  // Every clock: o_mode changes only by a commit, never while a frame holds it off, and (outside
  // reset) only to the mode the bench has written
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
    mode_q  <= mode;
    if (spi_cs_n) begin
      clocks_since_cs_rise <= clocks_since_cs_rise + 1;
    end else begin
      clocks_since_cs_rise <= 0;
    end
    if (rst_n && rst_n_q && (mode !== mode_q)) begin
      mode_changes <= mode_changes + 1;
      last_change_cycle <= cycle;
      if (hold_active && (!spi_cs_n || (clocks_since_cs_rise < HOLD_AFTER_RISE_CLOCKS))) begin
        fail($sformatf(
             "o_mode %s -> %s while an SPI frame is in progress", mode_q.name(), mode.name()));
      end
      if (mode !== expected_mode) begin
        fail($sformatf(
             "o_mode %s -> %s, expected %s", mode_q.name(), mode.name(), expected_mode.name()));
      end
    end
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_mut_top_commit_busy: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Reset edges a nanosecond after a clock edge, never on one
  task automatic apply_reset();
    #1ns;
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    #1ns;
    rst_n = 1'b1;
  endtask

  task automatic wait_bus_idle(input string where);
    int waited;
    waited = 0;
    while (!bus_idle && (waited < IDLE_LIMIT_CLOCKS)) begin
      @(posedge clk);
      waited++;
    end
    check(bus_idle === 1'b1, $sformatf(
          "%s: bus idle within %0d clocks of reset", where, IDLE_LIMIT_CLOCKS));
  endtask

  // The master's delays are whole nanoseconds: starting a quarter clock after an edge keeps every
  // SPI edge off the clock edges
  task automatic spi_align();
    @(posedge clk);
    #(SPI_OFFSET_NS * 1ns);
  endtask

  task automatic clear_flags();
    spi_align();
    u_spi.set_half_period_ns(SPI_HALF_NS);
    u_spi.write_regs(ADDR_FLAGS, 1, 64'(FLAGS_CLEAR_ALL));
  endtask

  task automatic read_flags(output logic [7:0] flags);
    logic [63:0] data;
    spi_align();
    u_spi.set_half_period_ns(SPI_HALF_NS);
    u_spi.read_regs(ADDR_FLAGS, 1, data);
    flags = data[7:0];
  endtask

  // A one-byte read of ID at a slow SCLK: CS_n low for 16 half periods and more
  task automatic held_frame(input int half_ns, input bit check_data, input string where);
    logic [63:0] data;
    u_spi.set_half_period_ns(half_ns);
    u_spi.read_regs(ADDR_ID, 1, data);
    u_spi.set_half_period_ns(SPI_HALF_NS);
    held_frames++;
    if (check_data) begin
      check(data[7:0] == ID_VALUE, $sformatf(
            "%s: ID read in the held frame %02h, expected %02h", where, data[7:0], ID_VALUE));
    end
  endtask

  // The mode write, at once the held frame, then the commit at the first bit end after CS_n rises
  task automatic commit_after_frame(input op_mode_e new_mode, input int half_ns,
                                    input string where);
    int changes_before;
    int waited;
    logic [7:0] flags;
    clear_flags();
    changes_before = mode_changes;
    spi_align();
    u_spi.set_half_period_ns(SPI_HALF_NS);
    expected_mode = new_mode;
    u_spi.write_regs(ADDR_SHADOW_MODE, 1, 64'(new_mode));
    hold_active = 1'b1;
    held_frame(half_ns, 1'b1, where);
    // read_regs returns after the CS_n high time: count from the rise
    waited = clocks_since_cs_rise;
    while ((mode !== new_mode) && (waited <= COMMIT_LIMIT_CLOCKS)) begin
      @(posedge clk);
      waited = clocks_since_cs_rise;
    end
    hold_active = 1'b0;
    check(mode === new_mode, $sformatf(
          "%s: o_mode %s within %0d clocks of the CS_n rise",
          where,
          new_mode.name(),
          COMMIT_LIMIT_CLOCKS
          ));
    check(mode_changes - changes_before <= 1, $sformatf("%s: one commit", where));
    if (mode === new_mode) begin
      if (waited > commit_latency_max) commit_latency_max = waited;
      if (waited < commit_latency_min) commit_latency_min = waited;
    end
    read_flags(flags);
    check(flags[FLAG_CONFIG_COMMITTED] && !flags[FLAG_CONFIG_REFUSED], $sformatf(
          "%s: FLAGS %02h, CONFIG_COMMITTED alone of the two expected", where, flags));
  endtask

  // An illegal mode code: nothing commits during or after the frame, the set is refused
  task automatic refused_after_frame(input logic [7:0] code, input int half_ns, input string where);
    int changes_before;
    logic [7:0] flags;
    clear_flags();
    changes_before = mode_changes;
    spi_align();
    u_spi.write_regs(ADDR_SHADOW_MODE, 1, 64'(code));
    hold_active = 1'b1;
    held_frame(half_ns, 1'b1, where);
    repeat (NO_COMMIT_WAIT_BITS * BIT_CLOCKS) @(posedge clk);
    hold_active = 1'b0;
    check(mode_changes == changes_before, $sformatf("%s: o_mode unchanged", where));
    read_flags(flags);
    check(flags[FLAG_CONFIG_REFUSED] && !flags[FLAG_CONFIG_COMMITTED], $sformatf(
          "%s: FLAGS %02h, CONFIG_REFUSED alone of the two expected", where, flags));
  endtask

  // Reset inside the held frame: the mode returns to NORMAL and the pending write is gone
  task automatic reset_inside_frame(input op_mode_e new_mode, input int half_ns,
                                    input string where);
    int changes_before;
    spi_align();
    u_spi.write_regs(ADDR_SHADOW_MODE, 1, 64'(new_mode));
    hold_active = 1'b1;
    fork
      held_frame(half_ns, 1'b0, where);
      begin
        repeat (BIT_CLOCKS) @(posedge clk);
        expected_mode = MODE_NORMAL;
        apply_reset();
      end
    join
    changes_before = mode_changes;
    repeat (NO_COMMIT_WAIT_BITS * BIT_CLOCKS) @(posedge clk);
    hold_active = 1'b0;
    check(mode === MODE_NORMAL, $sformatf("%s: o_mode NORMAL after reset", where));
    check(mode_changes == changes_before, $sformatf("%s: no commit after reset", where));
    wait_bus_idle(where);
  endtask

  function automatic op_mode_e other_mode(input op_mode_e current);
    // Both drive the pin, so the bus stays recessive and idle whichever is in use
    return (current == MODE_NORMAL) ? MODE_LOOPBACK_EXTERNAL : MODE_NORMAL;
  endfunction

  initial begin
    int half_ns;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed * 32'h9E37_79B9;
    cycle = 0;
    cases = 0;
    errors = 0;
    held_frames = 0;
    commit_latency_max = 0;
    commit_latency_min = COMMIT_LIMIT_CLOCKS + 1;
    hold_active = 1'b0;
    clocks_since_cs_rise = 0;
    mode_changes = 0;
    last_change_cycle = 0;
    expected_mode = MODE_NORMAL;
    rst_n = 1'b0;
    u_spi.set_seed(int'(seed));
    apply_reset();
    check(mode === MODE_NORMAL, "o_mode NORMAL after reset");
    wait_bus_idle("start");

    // Directed: the shortest and the longest held frame, both ways
    commit_after_frame(MODE_LOOPBACK_EXTERNAL, HOLD_HALF_MIN_NS, "directed short hold to LBE");
    commit_after_frame(MODE_NORMAL, HOLD_HALF_MIN_NS + HOLD_HALF_SPAN_NS,
                       "directed long hold to NORMAL");
    // Random hold lengths on the seed
    for (int index = 0; index < RANDOM_CASES; index++) begin
      half_ns = HOLD_HALF_MIN_NS + int'(next_random() % HOLD_HALF_SPAN_NS);
      commit_after_frame(other_mode(expected_mode), half_ns, $sformatf(
                         "random %0d hold %0d ns", index, half_ns));
    end
    // Bad input: illegal mode codes held off and then refused
    refused_after_frame(MODE_CODE_ILLEGAL_MIN, HOLD_HALF_MIN_NS, "illegal mode 4");
    refused_after_frame(8'hFF, HOLD_HALF_MIN_NS + int'(next_random() % HOLD_HALF_SPAN_NS),
                        "illegal mode FF");
    // Reset in operation, inside a held frame with a write pending
    reset_inside_frame(MODE_LOOPBACK_EXTERNAL, HOLD_HALF_MIN_NS + HOLD_HALF_SPAN_NS,
                       "reset inside the frame");
    // The block works again after that reset
    commit_after_frame(MODE_LOOPBACK_EXTERNAL, HOLD_HALF_MIN_NS, "after reset to LBE");

    $display("FIGURE tb_mut_top_commit_busy held_frames=%0d %s", held_frames,
             $sformatf("commit_clocks_after_cs_rise=%0d..%0d limit=%0d (S + 1 + N + 1)",
                       commit_latency_min, commit_latency_max, COMMIT_LIMIT_CLOCKS));
    $display("RESULT tb_mut_top_commit_busy cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_mut_top_commit_busy: %0d errors", errors);
  end

endmodule
