// Target test: on a clean bus the sample point lands within one 25 ns clock of the end of quantum
// 13. After eleven or more recessive bits a dominant pulse hard-syncs the DUT; its end is swept in
// 1 ns steps across the sample point, at the DUT pins, for the default and three other timings.
// A second DUT per timing runs with triple sampling (written over SPI): each of its three samples
// is located the same way, with the other two held at opposite levels so that it decides.
`timescale 1ns / 1ps
module tb_top_sample_point;
  import olive_sync_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam real TARGET_NS = 25.0;
  localparam int SETS = 4;
  localparam int DEFAULT_SET = 0;
  localparam int SET_PRESCALER[SETS] = '{DEFAULT_PRESCALER, 4, 1, 10};
  localparam int SET_PROP_SEG[SETS] = '{DEFAULT_PROP_SEG, 6, 5, 3};
  localparam int SET_PHASE_SEG1[SETS] = '{DEFAULT_PHASE_SEG1, 5, 6, 3};
  localparam int SET_PHASE_SEG2[SETS] = '{DEFAULT_PHASE_SEG2, 4, 4, 2};
  localparam int SET_SJW[SETS] = '{DEFAULT_SJW, 2, 4, 1};
  // Falling-edge phases after a rising clock edge, half-way between nanoseconds so that the
  // 1 ns sweep brackets the flip symmetrically and no input changes on a clock edge
  localparam int FIXED_PHASES = 5;
  localparam real FIXED_PHASE_NS[FIXED_PHASES] = '{0.5, 6.5, 12.5, 18.5, 24.5};
  localparam int PHASES = FIXED_PHASES + 1;
  // Sweep of the pulse length around the SP boundary
  localparam int SWEEP_BELOW_NS = 25;
  localparam int SWEEP_ABOVE_NS = 50;
  localparam int IDLE_BITS = 12;
  localparam int GLITCH_IDLE_BITS = 2;
  // The glitch inside the pulse starts a third of the way in: quanta away from both edges
  localparam int GLITCH_INSIDE_DIVISOR = 3;
  localparam int RESET_CLOCKS = 4;
  localparam int SAMPLE_WAIT_BITS = 3;
  localparam real MEASURE_TOLERANCE_NS = 1.0;
  // Distance recorded when the sweep shows no single flip: fails every check
  localparam real NO_FLIP_NS = 1.0e6;
  // Glitch checks on every other phase, on both sides of the flip
  localparam int GLITCH_PHASE_STEP = 2;
  localparam int FLIP_SIDES = 2;
  localparam int WATCHDOG_CLOCKS = 2_000_000;
  // Triple sampling runs beside the sweeps above and may take a little longer
  localparam int SAM_WATCHDOG_CLOCKS = 2_000_000;
  localparam int SAM_KINDS = 3;
  localparam int SAM_COARSE_STEP_NS = 5;
  localparam int SAM_COARSE_POINTS = (SWEEP_BELOW_NS + SWEEP_ABOVE_NS) / SAM_COARSE_STEP_NS + 1;
  localparam int SAM_CONFIG_WAIT_BITS = 14;
  localparam int SPI_BYTE_BITS = 8;
  localparam int SPI_HALF_PERIOD_NS = 100;
  localparam int SPI_GAP_NS = 150;
  // Pulse edges half a clock away from the sample instant they must fall on either side of
  localparam real HALF_CLOCK_NS = CLOCK_PERIOD_NS / 2.0;
  // A decoy pulse or gap ends this long past the sample it must cover
  localparam int SAM_TAIL_QUANTA = 2;
  // The filter passes only runs of P + 1 clocks while the samples are P apart: the first and the
  // last sample can be isolated (the other two at opposite levels) only with P >= 4 and room for a
  // gap of P + 1 clocks before the first sample
  localparam int SAM_ISOLATE_MIN_P = 4;
  localparam int SAM_ISOLATE_MIN_SP_QUANTA = 5;

  // Which sample of the three a triple-sampling sweep locates
  typedef enum {
    SAM_FIRST,
    SAM_SECOND,
    SAM_THIRD
  } sam_kind_e;

  typedef enum {
    GLITCH_NONE,
    GLITCH_IN_IDLE,
    GLITCH_IN_PULSE
  } glitch_e;

  logic clk;
  logic [SETS-1:0] rst_n;
  logic [SETS-1:0] can_rx;
  logic [SETS-1:0] can_tx;
  logic [SETS-1:0] miso;
  logic [SETS-1:0] miso_oe;
  logic [SETS-1:0] tx_point;
  logic [SETS-1:0] sample_point;
  logic [SETS-1:0] sampled_bit;
  logic [SETS-1:0] bit_error;
  logic [SETS-1:0] hard_sync;
  logic [SETS-1:0] resync;
  logic [SETS-1:0] bus_idle;
  logic [SETS-1:0] hs_enabled;
  logic [SETS-1:0] irq;
  logic [1:0] mode[SETS];

  // Triple-sampling copies of the four timings
  logic [SETS-1:0] sam_rst_n;
  logic [SETS-1:0] sam_can_rx;
  logic [SETS-1:0] sam_can_tx;
  logic [SETS-1:0] sam_sclk;
  logic [SETS-1:0] sam_cs_n;
  logic [SETS-1:0] sam_mosi;
  logic [SETS-1:0] sam_miso;
  logic [SETS-1:0] sam_miso_oe;
  logic [SETS-1:0] sam_tx_point;
  logic [SETS-1:0] sam_sample_point;
  logic [SETS-1:0] sam_sampled_bit;
  logic [SETS-1:0] sam_bit_error;
  logic [SETS-1:0] sam_hard_sync;
  logic [SETS-1:0] sam_resync;
  logic [SETS-1:0] sam_bus_idle;
  logic [SETS-1:0] sam_hs_enabled;
  logic [SETS-1:0] sam_irq;
  logic [1:0] sam_mode[SETS];

  for (genvar set = 0; set < SETS; set++) begin : g_set
    olive_sync_top #(
        .PRESCALER (SET_PRESCALER[set]),
        .PROP_SEG  (SET_PROP_SEG[set]),
        .PHASE_SEG1(SET_PHASE_SEG1[set]),
        .PHASE_SEG2(SET_PHASE_SEG2[set]),
        .SJW       (SET_SJW[set])
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n[set]),
        .i_can_rx      (can_rx[set]),
        .o_can_tx      (can_tx[set]),
        .i_spi_sclk    (1'b0),
        .i_spi_cs_n    (1'b1),
        .i_spi_mosi    (1'b0),
        .o_spi_miso    (miso[set]),
        .o_spi_miso_oe (miso_oe[set]),
        .i_tx_bit      (1'b1),
        .i_tx_enable   (1'b0),
        .o_tx_point    (tx_point[set]),
        .o_sample_point(sample_point[set]),
        .o_sampled_bit (sampled_bit[set]),
        .o_bit_error   (bit_error[set]),
        .o_hard_sync   (hard_sync[set]),
        .o_resync      (resync[set]),
        .o_bus_idle    (bus_idle[set]),
        .o_hs_enabled  (hs_enabled[set]),
        .o_irq         (irq[set]),
        .o_mode        (mode[set])
    );

    // Assertions
    a_no_bit_error :
    assert property (@(posedge clk) disable iff (!rst_n[set]) !bit_error[set])
    else $error("o_bit_error without transmission");

    a_can_tx_recessive :
    assert property (@(posedge clk) disable iff (!rst_n[set]) can_tx[set])
    else $error("o_can_tx dominant without transmission");

    a_mode_normal :
    assert property (@(posedge clk) disable iff (!rst_n[set]) mode[set] == MODE_NORMAL)
    else $error("o_mode not NORMAL without a mode write");
  end

  for (genvar set = 0; set < SETS; set++) begin : g_sam
    olive_sync_top #(
        .PRESCALER (SET_PRESCALER[set]),
        .PROP_SEG  (SET_PROP_SEG[set]),
        .PHASE_SEG1(SET_PHASE_SEG1[set]),
        .PHASE_SEG2(SET_PHASE_SEG2[set]),
        .SJW       (SET_SJW[set])
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (sam_rst_n[set]),
        .i_can_rx      (sam_can_rx[set]),
        .o_can_tx      (sam_can_tx[set]),
        .i_spi_sclk    (sam_sclk[set]),
        .i_spi_cs_n    (sam_cs_n[set]),
        .i_spi_mosi    (sam_mosi[set]),
        .o_spi_miso    (sam_miso[set]),
        .o_spi_miso_oe (sam_miso_oe[set]),
        .i_tx_bit      (1'b1),
        .i_tx_enable   (1'b0),
        .o_tx_point    (sam_tx_point[set]),
        .o_sample_point(sam_sample_point[set]),
        .o_sampled_bit (sam_sampled_bit[set]),
        .o_bit_error   (sam_bit_error[set]),
        .o_hard_sync   (sam_hard_sync[set]),
        .o_resync      (sam_resync[set]),
        .o_bus_idle    (sam_bus_idle[set]),
        .o_hs_enabled  (sam_hs_enabled[set]),
        .o_irq         (sam_irq[set]),
        .o_mode        (sam_mode[set])
    );


    // Assertions
    a_no_bit_error :
    assert property (@(posedge clk) disable iff (!sam_rst_n[set]) !sam_bit_error[set])
    else $error("o_bit_error without transmission (triple sampling)");

    a_can_tx_recessive :
    assert property (@(posedge clk) disable iff (!sam_rst_n[set]) sam_can_tx[set])
    else $error("o_can_tx dominant without transmission (triple sampling)");

    a_mode_normal :
    assert property (@(posedge clk) disable iff (!sam_rst_n[set]) sam_mode[set] == MODE_NORMAL)
    else $error("o_mode not NORMAL with only triple sampling written");
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  int watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks++;
    if (watchdog_clocks > WATCHDOG_CLOCKS + SAM_WATCHDOG_CLOCKS)
      $fatal(1, "tb_top_sample_point: watchdog expired");
  end

  int seed;
  int errors;
  int cases;
  real phase_ns[PHASES];
  real worst_ns[SETS];
  int flip_ns[SETS][PHASES];
  int reset_step[SETS];
  int sam_reset_step[SETS];
  real sam_worst_ns[SETS][SAM_KINDS];
  bit sam_measured[SETS][SAM_KINDS];
  int sam_cases;

  function automatic int sp_clocks(input int set);
    return (SYNC_SEG_TQ + SET_PROP_SEG[set] + SET_PHASE_SEG1[set]) * SET_PRESCALER[set];
  endfunction

  function automatic int bit_clocks(input int set);
    int quanta;
    quanta = SYNC_SEG_TQ + SET_PROP_SEG[set] + SET_PHASE_SEG1[set] + SET_PHASE_SEG2[set];
    return quanta * SET_PRESCALER[set];
  endfunction

  // A glitch shorter than one quantum by two nanoseconds covers at most P samples
  function automatic real glitch_ns(input int set);
    return CLOCK_PERIOD_NS * SET_PRESCALER[set] - 2.0;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endtask

  // Holds the line recessive, then drives one dominant pulse whose falling edge is phase after a
  // rising clock edge and whose length is pulse_ns; returns the sampled value of that bit
  task automatic measure(input int set, input real phase, input int pulse_ns, input glitch_e glitch,
                         output logic value);
    real bit_ns;
    int  hard_syncs;
    int  resyncs;
    int  waited;
    bit  done;
    bit_ns = CLOCK_PERIOD_NS * bit_clocks(set);
    can_rx[set] = 1'b1;
    if (glitch == GLITCH_IN_IDLE) begin
      #(bit_ns * (IDLE_BITS - GLITCH_IDLE_BITS));
      @(posedge clk);
      #(phase);
      can_rx[set] = 1'b0;
      #(glitch_ns(set));
      can_rx[set] = 1'b1;
      #(bit_ns * GLITCH_IDLE_BITS);
    end else begin
      #(bit_ns * IDLE_BITS);
    end
    @(posedge clk);
    #(phase);
    hard_syncs = 0;
    resyncs = 0;
    value = 1'bx;
    done = 1'b0;
    can_rx[set] = 1'b0;
    fork
      begin
        if (glitch == GLITCH_IN_PULSE) begin
          #(pulse_ns / GLITCH_INSIDE_DIVISOR);
          can_rx[set] = 1'b1;
          #(glitch_ns(set));
          can_rx[set] = 1'b0;
          #(pulse_ns - pulse_ns / GLITCH_INSIDE_DIVISOR - glitch_ns(set));
        end else begin
          #(pulse_ns);
        end
        can_rx[set] = 1'b1;
      end
      begin
        waited = 0;
        while (!done) begin
          @(posedge clk);
          waited++;
          if (hard_sync[set]) hard_syncs++;
          if (resync[set]) resyncs++;
          if (sample_point[set] && (hard_syncs > 0)) begin
            value = sampled_bit[set];
            done  = 1'b1;
          end
          if (waited > SAMPLE_WAIT_BITS * bit_clocks(set)) begin
            fail($sformatf("set %0d: no sample point after the pulse", set));
            done = 1'b1;
          end
        end
      end
    join
    cases++;
    if ((hard_syncs != 1) || (resyncs != 0)) begin
      fail($sformatf(
           "set %0d: %0d hard syncs and %0d resyncs for one pulse", set, hard_syncs, resyncs));
    end
  endtask

  // Sweeps the pulse end across the sample point for every phase and records the first length
  // that the DUT samples dominant
  task automatic sweep(input int set);
    int sp_ns;
    int step;
    sp_ns = sp_clocks(set) * int'(CLOCK_PERIOD_NS);
    worst_ns[set] = 0.0;
    step = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      logic value;
      int   flip;
      int   flips;
      real  distance;
      real  expected;
      flip  = -1;
      flips = 0;
      for (int pulse = sp_ns - SWEEP_BELOW_NS; pulse <= sp_ns + SWEEP_ABOVE_NS; pulse++) begin
        // Reset in operation once per set, while the line idles
        if (step == reset_step[set]) begin
          @(posedge clk);
          rst_n[set] <= 1'b0;
          repeat (RESET_CLOCKS) @(posedge clk);
          rst_n[set] <= 1'b1;
        end
        step++;
        measure(set, phase_ns[phase], pulse, GLITCH_NONE, value);
        if (value === 1'b0) begin
          if (flip < 0) flip = pulse;
        end else if (value === 1'b1) begin
          if (flip >= 0) flips++;
        end else begin
          fail($sformatf("set %0d: sampled value %b", set, value));
        end
      end
      if ((flip < 0) || (flip == sp_ns - SWEEP_BELOW_NS) || (flips != 0)) begin
        fail($sformatf(
             "set %0d phase %0.1f ns: not one flip (first dominant %0d, %0d after)",
             set,
             phase_ns[phase],
             flip,
             flips
             ));
        distance = NO_FLIP_NS;
      end else begin
        // The flip lies between flip - 1 and flip
        distance = real'(flip) - 0.5 - real'(sp_ns);
      end
      flip_ns[set][phase] = flip;
      // The synchronizer takes the edge at the next rising clock edge; the sampled instant is
      // exactly SP clocks after that one (Bit timing)
      expected = CLOCK_PERIOD_NS - phase_ns[phase];
      if ((distance - expected > MEASURE_TOLERANCE_NS)
          || (expected - distance > MEASURE_TOLERANCE_NS)) begin
        fail($sformatf(
             "set %0d phase %0.1f ns: sampled %0.1f ns after SP, expected %0.1f ns",
             set,
             phase_ns[phase],
             distance,
             expected
             ));
      end
      if ((distance > worst_ns[set]) || (-distance > worst_ns[set])) begin
        worst_ns[set] = (distance < 0.0) ? -distance : distance;
      end
      $display(
          "SWEEP set=%0d P=%0d SP=%0d clocks (%0d ns) phase=%0.1f ns flip=%0d ns distance=%0.1f ns",
          set, SET_PRESCALER[set], sp_clocks(set), sp_ns, phase_ns[phase], flip, distance);
    end
  endtask

  // Bad input: glitches shorter than one quantum, one quantum or more from the real edges, change
  // no sampled value on both sides of the flip
  task automatic glitch_checks(input int set);
    for (int phase = 0; phase < PHASES; phase += GLITCH_PHASE_STEP) begin
      for (int side = 0; side < FLIP_SIDES; side++) begin
        int   pulse;
        logic value;
        logic expected;
        if (flip_ns[set][phase] < 0) continue;
        pulse = flip_ns[set][phase] - 1 + side;
        expected = (side == 0) ? 1'b1 : 1'b0;
        measure(set, phase_ns[phase], pulse, GLITCH_IN_IDLE, value);
        if (value !== expected) begin
          fail($sformatf(
               "set %0d: glitch in idle changed the sample (%b, pulse %0d ns)", set, value, pulse));
        end
        measure(set, phase_ns[phase], pulse, GLITCH_IN_PULSE, value);
        if (value !== expected) begin
          fail($sformatf(
               "set %0d: glitch in the pulse changed the sample (%b, pulse %0d ns)",
               set,
               value,
               pulse
               ));
        end
      end
    end
  endtask

  // SPI of the triple-sampling copies, mode 0 at 5 MHz, driven from here so that the bench still
  // builds from the package, the top and this file alone (the gate-level run). MOSI changes on the
  // SCLK fall, MISO is taken on the SCLK rise; the pins change on falling clock edges only.
  task automatic sam_spi_frame(input int set, input logic [2*SPI_BYTE_BITS-1:0] mosi_bits,
                               output logic [SPI_BYTE_BITS-1:0] miso_byte);
    @(negedge clk);
    miso_byte = '0;
    sam_cs_n[set] = 1'b0;
    sam_mosi[set] = mosi_bits[2*SPI_BYTE_BITS-1];
    #(SPI_GAP_NS * 1ns);
    for (int bit_index = 0; bit_index < 2 * SPI_BYTE_BITS; bit_index++) begin
      sam_sclk[set] = 1'b1;
      if (bit_index >= SPI_BYTE_BITS) miso_byte = {miso_byte[SPI_BYTE_BITS-2:0], sam_miso[set]};
      #(SPI_HALF_PERIOD_NS * 1ns);
      sam_sclk[set] = 1'b0;
      if (bit_index + 1 < 2 * SPI_BYTE_BITS) begin
        sam_mosi[set] = mosi_bits[2*SPI_BYTE_BITS-2-bit_index];
        #(SPI_HALF_PERIOD_NS * 1ns);
      end
    end
    #(SPI_GAP_NS * 1ns);
    sam_cs_n[set] = 1'b1;
    sam_mosi[set] = 1'b0;
    #(SPI_GAP_NS * 1ns);
  endtask

  task automatic sam_spi_write(input int set, input logic [ADDR_W-1:0] addr,
                               input logic [7:0] data);
    logic [SPI_BYTE_BITS-1:0] unused_miso;
    sam_spi_frame(set, {1'b1, addr, data}, unused_miso);
  endtask

  task automatic sam_spi_read(input int set, input logic [ADDR_W-1:0] addr,
                              output logic [7:0] data);
    sam_spi_frame(set, {1'b0, addr, 8'h00}, data);
  endtask

  // Writes SHADOW_SAM = 1 on an idle line and checks that the commit made it active
  task automatic configure_sam(input int set);
    logic [7:0] value;
    sam_can_rx[set] = 1'b1;
    sam_spi_read(set, ADDR_ACTIVE_SAM, value);
    sam_cases++;
    if (value !== 8'h00)
      fail($sformatf("set %0d: ACTIVE_SAM %02h after reset, expected 00", set, value));
    sam_spi_write(set, ADDR_SHADOW_SAM, 8'h01);
    #(CLOCK_PERIOD_NS * bit_clocks(set) * SAM_CONFIG_WAIT_BITS);
    sam_spi_read(set, ADDR_ACTIVE_SAM, value);
    sam_cases++;
    if (value !== 8'h01) fail($sformatf("set %0d: ACTIVE_SAM %02h, expected 01", set, value));
    sam_spi_read(set, ADDR_STATUS2, value);
    sam_cases++;
    if (value !== (8'h01 << STATUS2_SAM)) begin
      fail($sformatf(
           "set %0d: STATUS2 %02h with triple sampling, expected %02h",
           set,
           value,
           8'h01 << STATUS2_SAM
           ));
    end
  endtask

  // Every sweep needs a sample instant on either side within reach of the filter
  function automatic bit sam_kind_possible(input int set, input sam_kind_e kind);
    if (kind == SAM_SECOND) return 1'b1;
    return (SET_PRESCALER[set] >= SAM_ISOLATE_MIN_P) && (sp_clocks(
        set
    ) >= SAM_ISOLATE_MIN_SP_QUANTA * SET_PRESCALER[set] + 2);
  endfunction

  // Sample k (0..2) sits at SP - (2 - k) x P clocks after the first clock edge that samples the
  // falling edge, which comes CLOCK_PERIOD_NS - phase after it
  function automatic real sam_sample_ns(input int set, input int sample, input real phase);
    return real'((sp_clocks(set) - (2 - sample) * SET_PRESCALER[set])) * CLOCK_PERIOD_NS +
        CLOCK_PERIOD_NS - phase;
  endfunction

  function automatic int sam_boundary_ns(input int set, input sam_kind_e kind);
    int sample;
    sample = (kind == SAM_FIRST) ? 0 : ((kind == SAM_SECOND) ? 1 : 2);
    return (sp_clocks(set) - (2 - sample) * SET_PRESCALER[set]) * int'(CLOCK_PERIOD_NS);
  endfunction

  // Idles, then drives from a falling edge phase after a rising clock edge the alternating levels
  // dominant, recessive, dominant ... for the given lengths; returns the sampled value of the bit
  task automatic measure_sam(input int set, input real phase, input int lengths_ns[$],
                             output logic value);
    real bit_ns;
    int  hard_syncs;
    int  resyncs;
    int  waited;
    bit  done;
    bit_ns = CLOCK_PERIOD_NS * bit_clocks(set);
    sam_can_rx[set] = 1'b1;
    #(bit_ns * IDLE_BITS);
    @(posedge clk);
    #(phase);
    hard_syncs = 0;
    resyncs = 0;
    value = 1'bx;
    done = 1'b0;
    fork
      begin
        foreach (lengths_ns[i]) begin
          sam_can_rx[set] = (i % 2 == 0) ? 1'b0 : 1'b1;
          #(lengths_ns[i] * 1ns);
        end
        sam_can_rx[set] = 1'b1;
      end
      begin
        waited = 0;
        while (!done) begin
          @(posedge clk);
          waited++;
          if (sam_hard_sync[set]) hard_syncs++;
          if (sam_resync[set]) resyncs++;
          if (sam_sample_point[set] && (hard_syncs > 0)) begin
            value = sam_sampled_bit[set];
            done  = 1'b1;
          end
          if (waited > SAMPLE_WAIT_BITS * bit_clocks(set)) begin
            fail($sformatf("set %0d: no sample point after the pulse (triple sampling)", set));
            done = 1'b1;
          end
        end
      end
    join
    sam_cases++;
    // The later falling edges come before the sample clock, after the hard sync: not eligible
    if ((hard_syncs != 1) || (resyncs != 0)) begin
      fail($sformatf(
           "set %0d: %0d hard syncs and %0d resyncs for one pattern (triple sampling)",
           set,
           hard_syncs,
           resyncs
           ));
    end
  endtask

  // Sweeps one edge across one of the three samples; the other two are held at opposite levels
  // so that the swept one decides the majority. First sample: dominant, recessive gap, dominant
  // from the swept edge to between the second and third sample. Second sample: the end of one
  // dominant pulse (the first sample dominant, the third recessive). Third sample: dominant to
  // just after the first sample, recessive gap, dominant again from the swept edge.
  task automatic sweep_sam(input int set, input sam_kind_e kind);
    int  boundary_ns;
    int  step;
    real bit_ns;
    boundary_ns = sam_boundary_ns(set, kind);
    bit_ns = CLOCK_PERIOD_NS * bit_clocks(set);
    sam_worst_ns[set][kind] = 0.0;
    sam_measured[set][kind] = 1'b1;
    step = 0;
    for (int phase = 0; phase < PHASES; phase++) begin
      logic value;
      int   flip;
      int   flips;
      real  distance;
      real  expected;
      logic value_early;
      int   first_ns;
      int   last_ns;
      int   gap_end_ns;
      int   tail_ns;
      flip = -1;
      flips = 0;
      // Value of the bit when the swept edge comes well before the sample
      value_early = (kind == SAM_SECOND) ? 1'b1 : 1'b0;
      first_ns = int'(sam_sample_ns(set, 0, phase_ns[phase]) + HALF_CLOCK_NS);
      last_ns = int'(sam_sample_ns(set, 2, phase_ns[phase]) - HALF_CLOCK_NS);
      gap_end_ns = SAM_TAIL_QUANTA * SET_PRESCALER[set] * int'(CLOCK_PERIOD_NS);
      tail_ns = gap_end_ns + SWEEP_ABOVE_NS;
      // Coarse steps over the whole range, then 1 ns steps in the bracket of the first change
      for (int pass = 0; pass < 2; pass++) begin
        int lo_ns;
        int hi_ns;
        int step_ns;
        int coarse_flip;
        coarse_flip = flip;
        lo_ns = (pass == 0) ? boundary_ns - SWEEP_BELOW_NS : coarse_flip - SAM_COARSE_STEP_NS + 1;
        hi_ns = (pass == 0) ? boundary_ns + SWEEP_ABOVE_NS : coarse_flip - 1;
        step_ns = (pass == 0) ? SAM_COARSE_STEP_NS : 1;
        if ((pass == 1) && ((coarse_flip < 0) || (coarse_flip == boundary_ns - SWEEP_BELOW_NS))) begin
          break;
        end
        if (pass == 1) flip = -1;
        for (int swept_ns = lo_ns; swept_ns <= hi_ns; swept_ns += step_ns) begin
          int lengths[$];
          if (step == sam_reset_step[set]) begin
            @(posedge clk);
            sam_rst_n[set] <= 1'b0;
            repeat (RESET_CLOCKS) @(posedge clk);
            sam_rst_n[set] <= 1'b1;
            configure_sam(set);
          end
          step++;
          lengths.delete();
          case (kind)
            SAM_FIRST: begin
              lengths.push_back(gap_end_ns);
              lengths.push_back(swept_ns - gap_end_ns);
              lengths.push_back(last_ns - swept_ns);
            end
            SAM_SECOND: lengths.push_back(swept_ns);
            default: begin
              lengths.push_back(first_ns);
              lengths.push_back(swept_ns - first_ns);
              lengths.push_back(tail_ns);
            end
          endcase
          measure_sam(set, phase_ns[phase], lengths, value);
          if (value === value_early) begin
            if (flip >= 0) flips++;
          end else if (value === !value_early) begin
            if (flip < 0) flip = swept_ns;
          end else begin
            fail($sformatf("set %0d: sampled value %b (triple sampling)", set, value));
          end
        end
        // No change in the fine bracket: the coarse point is the first changed one
        if ((pass == 1) && (flip < 0)) flip = coarse_flip;
      end
      if ((flip < 0) || (flip == boundary_ns - SWEEP_BELOW_NS) || (flips != 0)) begin
        fail($sformatf(
             "set %0d phase %0.1f ns %s: not one flip (first change %0d, %0d back)",
             set,
             phase_ns[phase],
             kind.name(),
             flip,
             flips
             ));
        distance = NO_FLIP_NS;
      end else begin
        distance = real'(flip) - 0.5 - real'(boundary_ns);
      end
      expected = CLOCK_PERIOD_NS - phase_ns[phase];
      if ((distance - expected > MEASURE_TOLERANCE_NS)
          || (expected - distance > MEASURE_TOLERANCE_NS)) begin
        fail($sformatf(
             "set %0d phase %0.1f ns %s: sampled %0.1f ns after its boundary, expected %0.1f ns",
             set,
             phase_ns[phase],
             kind.name(),
             distance,
             expected
             ));
      end
      if ((distance > sam_worst_ns[set][kind]) || (-distance > sam_worst_ns[set][kind])) begin
        sam_worst_ns[set][kind] = (distance < 0.0) ? -distance : distance;
      end
      $write("SWEEP_SAM set=%0d %s boundary=%0d ns phase=%0.1f ns ", set, kind.name(), boundary_ns,
             phase_ns[phase]);
      $display("flip=%0d ns distance=%0.1f ns", flip, distance);
    end
  endtask

  // One triple-sampling copy: configure, then locate each sample the filter lets through alone
  task automatic run_sam_set(input int set);
    configure_sam(set);
    for (int kind = 0; kind < SAM_KINDS; kind++) begin
      if (sam_kind_possible(set, sam_kind_e'(kind))) sweep_sam(set, sam_kind_e'(kind));
    end
  endtask

  initial begin
    real overall_ns;
    int  measured_sets;
    // A synthesized netlist holds the default timing only: +default_set_only measures that set
    bit  default_set_only;
    default_set_only = $test$plusargs("default_set_only");
    measured_sets = default_set_only ? 1 : SETS;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cases  = 0;
    for (int phase = 0; phase < FIXED_PHASES; phase++) phase_ns[phase] = FIXED_PHASE_NS[phase];
    phase_ns[FIXED_PHASES] = real'($urandom_range(int'(CLOCK_PERIOD_NS) - 1, 0)) + 0.5;
    for (int set = 0; set < SETS; set++) begin
      reset_step[set] = $urandom_range(PHASES * (SWEEP_BELOW_NS + SWEEP_ABOVE_NS), 1);
    end
    // Drawn after the stream above, so that the SAM-off sweeps see the same seeds as before
    sam_cases = 0;
    for (int set = 0; set < SETS; set++) begin
      sam_reset_step[set] = $urandom_range(PHASES * SAM_COARSE_POINTS, 1);
      for (int kind = 0; kind < SAM_KINDS; kind++) begin
        sam_worst_ns[set][kind] = 0.0;
        sam_measured[set][kind] = 1'b0;
      end
    end
    rst_n = '0;
    can_rx = '1;
    sam_rst_n = '0;
    sam_can_rx = '1;
    sam_sclk = '0;
    sam_cs_n = '1;
    sam_mosi = '0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= '1;
    sam_rst_n <= '1;
    fork
      begin
        sweep(0);
        glitch_checks(0);
      end
      if (!default_set_only) sweep(1);
      if (!default_set_only) sweep(2);
      if (!default_set_only) sweep(3);
      run_sam_set(0);
      if (!default_set_only) run_sam_set(1);
      if (!default_set_only) run_sam_set(2);
      if (!default_set_only) run_sam_set(3);
    join
    overall_ns = 0.0;
    for (int set = 0; set < measured_sets; set++) begin
      $write("SET %0d prescaler=%0d prop_seg=%0d phase_seg1=%0d ", set, SET_PRESCALER[set],
             SET_PROP_SEG[set], SET_PHASE_SEG1[set]);
      $display("phase_seg2=%0d sjw=%0d SP=%0d clocks worst_distance=%0.1f ns", SET_PHASE_SEG2[set],
               SET_SJW[set], sp_clocks(set), worst_ns[set]);
      if (worst_ns[set] > TARGET_NS) begin
        fail($sformatf(
             "set %0d: sample point %0.1f ns from the SP boundary, target %0.1f ns",
             set,
             worst_ns[set],
             TARGET_NS
             ));
      end
      if (worst_ns[set] > overall_ns) overall_ns = worst_ns[set];
    end
    $write("FIGURE tb_top_sample_point distance_from_quantum13_end=%0.1f ns target<=%0.1f ns ",
           worst_ns[DEFAULT_SET], TARGET_NS);
    $write("(default timing, SP=%0d clocks = %0d ns after the bus falling edge at the DUT pins, ",
           sp_clocks(DEFAULT_SET), sp_clocks(DEFAULT_SET) * int'(CLOCK_PERIOD_NS));
    $display("worst of %0d edge phases); worst over all %0d timings=%0.1f ns", PHASES,
             measured_sets, overall_ns);
    // Triple sampling: the third sample is the sample clock and carries the same target
    begin
      real sam_overall_ns;
      sam_overall_ns = 0.0;
      for (int set = 0; set < measured_sets; set++) begin
        $write("SET_SAM %0d SP=%0d clocks", set, sp_clocks(set));
        for (int kind = 0; kind < SAM_KINDS; kind++) begin
          sam_kind_e kind_name;
          kind_name = sam_kind_e'(kind);
          if (sam_measured[set][kind]) begin
            $write(" %s=%0.1f ns", kind_name.name(), sam_worst_ns[set][kind]);
            if (sam_worst_ns[set][kind] > TARGET_NS) begin
              fail($sformatf(
                   "set %0d: triple-sampling %s %0.1f ns from its boundary, target %0.1f ns",
                   set,
                   kind_name.name(),
                   sam_worst_ns[set][kind],
                   TARGET_NS
                   ));
            end
            if (sam_worst_ns[set][kind] > sam_overall_ns) begin
              sam_overall_ns = sam_worst_ns[set][kind];
            end
          end else if (sam_kind_possible(set, sam_kind_e'(kind))) begin
            fail($sformatf("set %0d: triple-sampling %s not measured", set, kind_name.name()));
          end else begin
            $write(" %s=not separable (P=%0d)", kind_name.name(), SET_PRESCALER[set]);
          end
        end
        $display("");
      end
      if (!sam_measured[DEFAULT_SET][SAM_THIRD]) fail("default timing: sample clock not measured");
      $write("FIGURE tb_top_sample_point_sam distance_from_quantum13_end=%0.1f ns ",
             sam_worst_ns[DEFAULT_SET][SAM_THIRD]);
      $write("target<=%0.1f ns (default timing, triple sampling on, third sample = SP=%0d clocks, ",
             TARGET_NS, sp_clocks(DEFAULT_SET));
      $write("worst of %0d edge phases); first sample from quantum 11 end=%0.1f ns, ", PHASES,
             sam_worst_ns[DEFAULT_SET][SAM_FIRST]);
      $write("second sample from quantum 12 end=%0.1f ns; ", sam_worst_ns[DEFAULT_SET][SAM_SECOND]);
      $display("worst over all %0d timings and samples=%0.1f ns", measured_sets, sam_overall_ns);
    end
    cases += sam_cases;
    $display("RESULT tb_top_sample_point cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_sample_point failed");
  end

endmodule
