// System test: olive_sync committed in mode LISTEN_ONLY, decoded into olive_bsp's listen-only
// input. Two remote nodes (+0.4 %, -0.4 %, 1.0 us round trip) send random frames of both formats
// and acknowledge each other; olive_bsp's host receives every frame, and neither block drives a
// dominant level (no ACK, no flag) at any time.
`timescale 1ns / 1ps
module tb_sys_listen_only;
  import olive_sync_tb_can_pkg::*;

  localparam string NAME = "tb_sys_listen_only";
  localparam int FRAMES_PER_REMOTE = 12;
  localparam int REMOTES = 2;
  localparam real REMOTE_PPM[REMOTES] = '{4_000.0, -4_000.0};
  localparam real ROUND_TRIP_NS = 1000.0;
  localparam int LOOP_PIECES = 4;
  localparam real PIECE_NS = ROUND_TRIP_NS / 2.0 / LOOP_PIECES;
  localparam real BIT_NS = 2000.0;
  localparam int DLC_MAX = 15;
  localparam int GAP_MAX_NS = 300_000;
  localparam int TRAFFIC_WAIT_BITS = 30_000;
  localparam int END_WAIT_BITS = 40;
  localparam longint WATCHDOG_CLOCKS = 8_000_000;

  olive_sys_tb_system #(
      .NAME           (NAME),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS)
  ) u_sys ();

  int seed;
  string outdir;
  longint driven_clocks;
  longint enable_clocks;
  bit watching;

  initial begin
    driven_clocks = 0;
    enable_clocks = 0;
    watching = 1'b0;
  end

  // After the commit of LISTEN_ONLY: olive_sync's TXD pin and olive_bsp's enable, every clock
  always @(posedge u_sys.clk) begin
    if (watching) begin
      if (u_sys.u_harness.can_tx !== 1'b1) driven_clocks++;
      if (u_sys.bsp_tx_enable !== 1'b0) enable_clocks++;
    end
  end

  function automatic can_node_engine remote_engine(input int remote);
    return (remote == 0) ? u_sys.u_remote0.engine : u_sys.u_remote1.engine;
  endfunction

  task automatic remote_traffic(input int remote);
    for (int k = 0; k < FRAMES_PER_REMOTE; k++) begin
      if ($urandom_range(3, 0) != 0) #(real'($urandom_range(GAP_MAX_NS, 0)) * 1ns);
      remote_engine(remote).queue_frame(u_sys.random_any_frame(remote + 1, DLC_MAX));
    end
  endtask

  initial begin
    int waited_bits;
    int mismatches;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    #1;
    u_sys.u_harness.set_dut_delays(PIECE_NS, PIECE_NS);
    u_sys.u_harness.set_dut_cable(PIECE_NS);
    for (int remote = 0; remote < REMOTES; remote++) begin
      u_sys.u_harness.set_remote_delays(remote, PIECE_NS, PIECE_NS);
      u_sys.u_harness.set_remote_cable(remote, PIECE_NS);
    end
    u_sys.u_harness.guard_dut_rxd();
    u_sys.u_remote0.set_ppm(REMOTE_PPM[0]);
    u_sys.u_remote1.set_ppm(REMOTE_PPM[1]);
    u_sys.open_traces(outdir);
    u_sys.bring_up(8'(olive_sync_pkg::MODE_LISTEN_ONLY));
    u_sys.check_value("olive_bsp listen-only input after the commit", u_sys.listen_only, 1);
    watching = 1'b1;
    fork
      remote_traffic(0);
      remote_traffic(1);
    join_none
    waited_bits = 0;
    while (((u_sys.u_remote0.engine.sent.size() < FRAMES_PER_REMOTE)
            || (u_sys.u_remote1.engine.sent.size() < FRAMES_PER_REMOTE))
           && (waited_bits < TRAFFIC_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited_bits++;
    end
    #(BIT_NS * END_WAIT_BITS * 1ns);
    watching = 1'b0;
    u_sys.close_traces(outdir);
    u_sys.check_value("frames on the bus", u_sys.bus_log.size(), REMOTES * FRAMES_PER_REMOTE);
    u_sys.check_value("frames received by olive_bsp's host", u_sys.bsp_received.size(),
                      u_sys.bus_log.size());
    mismatches = 0;
    for (int i = 0; (i < u_sys.bsp_received.size()) && (i < u_sys.bus_log.size()); i++) begin
      if (!u_sys.bsp_received[i].equals(u_sys.bus_log.frame[i])) mismatches++;
    end
    u_sys.check_value("frames received that differ from the bus", mismatches, 0);
    u_sys.check_value("clocks with olive_sync's TXD dominant", driven_clocks, 0);
    u_sys.check_value("clocks with olive_bsp's transmit enable set", enable_clocks, 0);
    u_sys.check_value("olive_bsp error events", u_sys.err_events, 0);
    u_sys.check_value("olive_bsp receive overruns", u_sys.overruns, 0);
    u_sys.check_value("olive_sync bit errors", u_sys.sync_bit_errors, 0);
    u_sys.check_value("remote0 errors", u_sys.u_remote0.engine.error_count, 0);
    u_sys.check_value("remote1 errors", u_sys.u_remote1.engine.error_count, 0);
    $display("FIGURE %s frames_on_bus=%0d received_by_olive_bsp_host=%0d (target all)", NAME,
             u_sys.bus_log.size(), u_sys.bsp_received.size());
    $display("FIGURE %s dominant_txd_clocks=%0d (target 0) tx_enable_clocks=%0d (target 0)", NAME,
             driven_clocks, enable_clocks);
    $display("RESULT %s cases=%0d errors=%0d", NAME, u_sys.cases, u_sys.errors);
    if (u_sys.errors == 0) $finish;
    else $fatal(1, "%s failed", NAME);
  end

endmodule
