// Shared top-level harness: 40 MHz clock, watchdog, the DUT with its parameters and pins, the SPI
// master with the register access tasks, the bit-stream model in front of the DUT, and a wired-AND
// bus with the DUT's transceiver and one transceiver per remote node. Pins only: nothing here looks
// inside the DUT.
`timescale 1ns / 1ps
module olive_sync_tb_harness
  import olive_sync_pkg::*;
#(
    parameter string NAME = "tb_top",
    parameter longint WATCHDOG_CLOCKS = 4_000_000,
    parameter int REMOTES = 1,
    // 1: the bit-stream model drives the bit interface; 0: the bench does, through i_tx_bit and
    // i_tx_enable, and the model is held in reset
    parameter bit STREAM = 1'b0,
    parameter int PRESCALER = DEFAULT_PRESCALER,
    parameter int PROP_SEG = DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = DEFAULT_PHASE_SEG2,
    parameter int SJW = DEFAULT_SJW,
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS,
    parameter int SPI_MAX_BYTES = DEFAULT_SPI_MAX_BYTES
) (
    output logic               o_clk,
    input  logic               i_rst_n,
    // The DUT's RXD pin and bit-interface inputs, as the bench makes them
    input  logic               i_can_rx,
    input  logic               i_tx_bit,
    input  logic               i_tx_enable,
    // Bus side: the DUT transceiver's RXD, the remote nodes' TXD and RXD, the bus line
    output logic               o_xcvr_rxd,
    input  logic [REMOTES-1:0] i_remote_txd,
    output logic [REMOTES-1:0] o_remote_rxd,
    output logic               o_bus_line
);

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam int NODES = REMOTES + 1;
  localparam int DUT_NODE = 0;
  localparam int FIRST_REMOTE_NODE = 1;
  localparam int QUARTERS = 4;
  localparam int REG16_BYTES = 2;

  logic clk;
  logic rst_n;

  // DUT pins
  logic can_rx;
  logic can_tx;
  logic spi_sclk;
  logic spi_cs_n;
  logic spi_mosi;
  logic spi_miso;
  logic spi_miso_oe;
  logic tx_bit;
  logic tx_enable;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic bit_error;
  logic hard_sync;
  logic resync;
  logic bus_idle;
  logic hs_enabled;
  logic irq;
  logic [1:0] mode;

  // Bit-stream model; a bench may hold it in reset on its own with stream_hold
  bit stream_hold;
  logic stream_rst_n;
  logic stream_tx_bit;
  logic stream_tx_enable;

  // Bus side
  logic [NODES-1:0] bus_tx;
  logic [NODES-1:0] bus_rx;
  logic bus_line;

  assign o_clk = clk;
  assign rst_n = i_rst_n;
  assign can_rx = i_can_rx;
  assign tx_bit = STREAM ? stream_tx_bit : i_tx_bit;
  assign tx_enable = STREAM ? stream_tx_enable : i_tx_enable;
  assign o_bus_line = bus_line;

  // Rising edges at 12.5 ns + k x 25 ns, away from whole-nanosecond stimulus edges
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_NS / 2.0) clk = ~clk;
  end

  longint watchdog_clocks;
  initial watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks++;
    if (watchdog_clocks > WATCHDOG_CLOCKS) $fatal(1, "%s: watchdog expired", NAME);
  end

  olive_sync_top #(
      .PRESCALER       (PRESCALER),
      .PROP_SEG        (PROP_SEG),
      .PHASE_SEG1      (PHASE_SEG1),
      .PHASE_SEG2      (PHASE_SEG2),
      .SJW             (SJW),
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT_CLKS),
      .SPI_MAX_BYTES   (SPI_MAX_BYTES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_can_rx      (can_rx),
      .o_can_tx      (can_tx),
      .i_spi_sclk    (spi_sclk),
      .i_spi_cs_n    (spi_cs_n),
      .i_spi_mosi    (spi_mosi),
      .o_spi_miso    (spi_miso),
      .o_spi_miso_oe (spi_miso_oe),
      .i_tx_bit      (tx_bit),
      .i_tx_enable   (tx_enable),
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

  initial stream_hold = 1'b0;
  assign stream_rst_n = STREAM && rst_n && !stream_hold;

  olive_sync_tb_bitstream #(
      .NAME("dut")
  ) u_stream (
      .i_clk         (clk),
      .i_rst_n       (stream_rst_n),
      .i_tx_point    (tx_point),
      .i_sample_point(sample_point),
      .i_sampled_bit (sampled_bit),
      .i_bit_error   (bit_error),
      .i_can_tx      (can_tx),
      .o_tx_bit      (stream_tx_bit),
      .o_tx_enable   (stream_tx_enable)
  );

  olive_sync_tb_spi_master u_spi (
      .o_sclk(spi_sclk),
      .o_cs_n(spi_cs_n),
      .o_mosi(spi_mosi),
      .i_miso(spi_miso)
  );

  olive_sync_tb_transceiver u_dut_xcvr (
      .i_txd   (can_tx),
      .o_bus_tx(bus_tx[DUT_NODE]),
      .i_bus_rx(bus_rx[DUT_NODE]),
      .o_rxd   (o_xcvr_rxd)
  );

  // Remote transceivers; their delays are set through the harness arrays and an event, since a
  // generate block cannot be indexed by a variable
  realtime remote_txd_ns[REMOTES];
  realtime remote_rxd_ns[REMOTES];
  event remote_delays_set;

  for (genvar remote = 0; remote < REMOTES; remote++) begin : g_remote
    olive_sync_tb_transceiver u_xcvr (
        .i_txd   (i_remote_txd[remote]),
        .o_bus_tx(bus_tx[FIRST_REMOTE_NODE+remote]),
        .i_bus_rx(bus_rx[FIRST_REMOTE_NODE+remote]),
        .o_rxd   (o_remote_rxd[remote])
    );
    always @(remote_delays_set) u_xcvr.set_delays(remote_txd_ns[remote], remote_rxd_ns[remote]);
  end

  olive_sync_tb_bus #(
      .NODES(NODES)
  ) u_bus (
      .i_tx  (bus_tx),
      .o_rx  (bus_rx),
      .o_line(bus_line)
  );

  initial begin
    for (int remote = 0; remote < REMOTES; remote++) begin
      remote_txd_ns[remote] = 0.0;
      remote_rxd_ns[remote] = 0.0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus set-up. Node 0 is the DUT, remote r is node r + 1.
  // ---------------------------------------------------------------------------------------------
  task automatic set_dut_delays(input realtime txd_ns, input realtime rxd_ns);
    u_dut_xcvr.set_delays(txd_ns, rxd_ns);
  endtask

  task automatic set_remote_delays(input int remote, input realtime txd_ns, input realtime rxd_ns);
    remote_txd_ns[remote] = txd_ns;
    remote_rxd_ns[remote] = rxd_ns;
    // The generate blocks apply the new delays in this time step
    ->remote_delays_set;
  endtask

  task automatic set_dut_cable(input realtime delay_ns);
    u_bus.set_cable(DUT_NODE, delay_ns);
  endtask

  task automatic set_remote_cable(input int remote, input realtime delay_ns);
    u_bus.set_cable(FIRST_REMOTE_NODE + remote, delay_ns);
  endtask

  // Own loop of each side (TXD, RXD and its cable both ways), cut in four equal pieces
  task automatic set_own_loops(input real dut_own_ns, input real remote_own_ns);
    real dut_piece;
    real remote_piece;
    dut_piece = dut_own_ns / QUARTERS;
    remote_piece = remote_own_ns / QUARTERS;
    set_dut_delays(dut_piece, dut_piece);
    set_remote_delays(0, remote_piece, remote_piece);
    set_dut_cable(dut_piece);
    set_remote_cable(0, remote_piece);
  endtask

  // Round-trip loop delay T between the DUT and remote 0: from a TXD edge of one node to the RXD
  // of the other and back, t_txd + t_rxd of both and each cable both ways. The DUT side takes
  // share quarters, split evenly over its TXD, RXD and cable (share x T / 16 each), the remote
  // side the rest in the same way.
  task automatic set_loop_split(input real loop_ns, input int share);
    set_own_loops(loop_ns * share / QUARTERS, loop_ns * (QUARTERS - share) / QUARTERS);
  endtask

  // The DUT's RXD changes off the clock's sampling edges (the synchronizer is simulated exactly)
  task automatic guard_dut_rxd();
    u_dut_xcvr.set_rx_guard(CLOCK_PERIOD_NS, CLOCK_PERIOD_NS / 2.0);
  endtask

  task automatic open_trace(input string path);
    u_bus.open_trace(path);
  endtask

  task automatic close_trace();
    u_bus.close_trace();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register access. SPI pins change on falling clock edges only, away from the sampling edge.
  // With crc_frames set, frames carry the CRC-8 and every read's CRC is checked and counted.
  // ---------------------------------------------------------------------------------------------
  bit crc_frames;
  int crc_reads_checked;
  int crc_read_failures;

  initial begin
    crc_frames = 1'b0;
    crc_reads_checked = 0;
    crc_read_failures = 0;
  end

  task automatic set_crc_frames(input bit enable);
    crc_frames = enable;
  endtask

  task automatic spi_write(input logic [ADDR_W-1:0] addr, input int num_bytes,
                           input logic [63:0] data);
    @(negedge clk);
    if (crc_frames) u_spi.write_regs_crc(addr, num_bytes, data);
    else u_spi.write_regs(addr, num_bytes, data);
  endtask

  task automatic spi_read(input logic [ADDR_W-1:0] addr, input int num_bytes,
                          output logic [63:0] data);
    bit crc_ok;
    @(negedge clk);
    if (crc_frames) begin
      u_spi.read_regs_crc(addr, num_bytes, data, crc_ok);
      crc_reads_checked++;
      if (!crc_ok) begin
        crc_read_failures++;
        $display("ERROR %s: CRC of the read of 0x%02h, %0d bytes", NAME, addr, num_bytes);
      end
    end else begin
      u_spi.read_regs(addr, num_bytes, data);
    end
  endtask

  // A raw frame of num_bits MOSI bits, MSB first (bad frames included)
  task automatic spi_frame(input logic [127:0] bits, input int num_bits);
    logic [127:0] miso_bits;
    @(negedge clk);
    u_spi.frame_bits(bits, num_bits, miso_bits);
  endtask

  task automatic write_reg(input logic [ADDR_W-1:0] addr, input logic [7:0] value);
    spi_write(addr, 1, {56'h0, value});
  endtask

  task automatic read_reg(input logic [ADDR_W-1:0] addr, output logic [7:0] value);
    logic [63:0] data;
    spi_read(addr, 1, data);
    value = data[7:0];
  endtask

  // A 16-bit register pair, low byte first, read in one frame
  task automatic read_reg16(input logic [ADDR_W-1:0] addr, output logic [15:0] value);
    logic [63:0] data;
    spi_read(addr, REG16_BYTES, data);
    value = data[15:0];
  endtask

  // Assertions
  a_can_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(can_tx))
  else $error("%s: o_can_tx unknown", NAME);

  a_sampled_known :
  assert property (@(posedge clk) disable iff (!rst_n) sample_point |-> !$isunknown(sampled_bit))
  else $error("%s: o_sampled_bit unknown at a sample point", NAME);

endmodule
