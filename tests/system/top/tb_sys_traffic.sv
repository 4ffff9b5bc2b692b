// System test: random traffic of every format between olive_bsp's host queue and two remote nodes,
// 1.0 us round-trip loop delay, 500 kbit/s. olive_sync runs at the nominal clock; each named seed
// sets the two remotes' offsets from a table: amber +1 % and 0 %, basalt -1 % and 0 %, cobalt
// +0.6 % and -0.6 %: each remote within +/-1 % of olive_sync, the two remotes within 1.46 % of
// each other, the oscillator tolerance of a pair of nodes with the default timing. Every frame sent
// reaches every other node; olive_sync's bit errors are exactly the ACK slots and arbitration
// losses of olive_bsp.
`timescale 1ns / 1ps
module tb_sys_traffic;
  import olive_sync_tb_can_pkg::*;

  localparam string NAME = "tb_sys_traffic";
  localparam int FRAMES_PER_NODE = 12;
  localparam int DLC_MAX = 15;
  localparam int NODES = 3;
  localparam int BSP_NODE = 0;
  localparam int REMOTES = 2;
  // Requirement: a remote node off by up to +/-1 % from this node
  localparam real REMOTE_PPM_MAX = 10_000.0;
  // ISO 11898-1, bit timing, oscillator tolerance of one node against the nominal clock: the
  // smaller of min(PHASE_SEG1, PHASE_SEG2) / (2 x (13 x bit quanta - PHASE_SEG2)) and
  // SJW / (20 x bit quanta); two nodes may differ by twice that (about 14 634 ppm for the default
  // timing, whose second term is the larger)
  localparam int BIT_TQ = 1 + olive_sync_pkg::DEFAULT_PROP_SEG + olive_sync_pkg::DEFAULT_PHASE_SEG1
      + olive_sync_pkg::DEFAULT_PHASE_SEG2;
  localparam int PHASE_SEG_MIN = (olive_sync_pkg::DEFAULT_PHASE_SEG1
      < olive_sync_pkg::DEFAULT_PHASE_SEG2) ? olive_sync_pkg::DEFAULT_PHASE_SEG1
      : olive_sync_pkg::DEFAULT_PHASE_SEG2;
  localparam real NODE_TOLERANCE_PHASE = real'(PHASE_SEG_MIN)
      / (2.0 * real'(13 * BIT_TQ - olive_sync_pkg::DEFAULT_PHASE_SEG2));
  localparam real NODE_TOLERANCE_SJW = real'(olive_sync_pkg::DEFAULT_SJW) / (20.0 * real'(BIT_TQ));
  localparam real NODE_TOLERANCE_PPM = 1.0e6 * ((NODE_TOLERANCE_PHASE < NODE_TOLERANCE_SJW) ?
      NODE_TOLERANCE_PHASE : NODE_TOLERANCE_SJW);
  localparam real PAIR_TOLERANCE_PPM = 2.0 * NODE_TOLERANCE_PPM;
  // Remote oscillator offsets by named seed, against olive_sync's nominal clock: one remote at
  // either limit with the other nominal, then both directions at once inside the pair tolerance
  localparam int SEEDS = 3;
  localparam int SEED_FIRST = 1;
  localparam string SEED_NAME[SEEDS] = '{"amber", "basalt", "cobalt"};
  localparam real REMOTE_PPM_BY_SEED[SEEDS][REMOTES] = '{
      '{10_000.0, 0.0},  // amber (1)
      '{-10_000.0, 0.0},  // basalt (2)
      '{6_000.0, -6_000.0}  // cobalt (3)
  };
  // Every node's own loop (TXD, cable both ways, RXD) is half the round trip, so that the round
  // trip between any two nodes is 1.0 us
  localparam real ROUND_TRIP_NS = 1000.0;
  localparam int LOOP_PIECES = 4;
  localparam real PIECE_NS = ROUND_TRIP_NS / 2.0 / LOOP_PIECES;
  localparam real BIT_NS = 2000.0;
  // Queue gaps: a quarter of the requests come at once, the rest after up to 300 us
  localparam int GAP_MAX_NS = 300_000;
  localparam int END_WAIT_BITS = 40;
  localparam int TRAFFIC_WAIT_BITS = 60_000;
  localparam longint WATCHDOG_CLOCKS = 8_000_000;

  olive_sys_tb_system #(
      .NAME           (NAME),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS)
  ) u_sys ();

  can_frame remote_queued[REMOTES][$];
  int seed;
  int seed_row;
  string outdir;
  real remote_ppm[REMOTES];
  real remote_apart_ppm;

  // The offsets of this seed from the table, each checked against the requirement and the pair
  // against the tolerance; a seed without a row fails
  task automatic choose_offsets();
    seed_row = seed - SEED_FIRST;
    if ((seed_row < 0) || (seed_row >= SEEDS)) begin
      u_sys.fail($sformatf("no remote offsets for seed %0d", seed));
      $display("RESULT %s cases=%0d errors=%0d", NAME, u_sys.cases, u_sys.errors);
      $fatal(1, "%s failed", NAME);
    end
    for (int remote = 0; remote < REMOTES; remote++) begin
      remote_ppm[remote] = REMOTE_PPM_BY_SEED[seed_row][remote];
      u_sys.cases++;
      if ((remote_ppm[remote] > REMOTE_PPM_MAX) || (remote_ppm[remote] < -REMOTE_PPM_MAX)) begin
        u_sys.fail($sformatf(
                   "remote%0d at %0d ppm, beyond +/-%0d ppm",
                   remote,
                   int'(remote_ppm[remote]),
                   int'(REMOTE_PPM_MAX)
                   ));
      end
    end
    remote_apart_ppm = remote_ppm[0] - remote_ppm[1];
    if (remote_apart_ppm < 0.0) remote_apart_ppm = -remote_apart_ppm;
    u_sys.cases++;
    if (remote_apart_ppm > PAIR_TOLERANCE_PPM) begin
      u_sys.fail($sformatf(
                 "remotes %0d ppm apart, beyond the pair tolerance of %0d ppm",
                 int'(remote_apart_ppm),
                 int'(PAIR_TOLERANCE_PPM)
                 ));
    end
  endtask

  task automatic random_gap();
    if ($urandom_range(3, 0) != 0) #(real'($urandom_range(GAP_MAX_NS, 0)) * 1ns);
  endtask

  task automatic remote_traffic(input int remote);
    can_frame frame;
    for (int k = 0; k < FRAMES_PER_NODE; k++) begin
      random_gap();
      frame = u_sys.random_any_frame(remote + 1, DLC_MAX);
      remote_queued[remote].push_back(frame.copy());
      if (remote == 0) u_sys.u_remote0.engine.queue_frame(frame);
      else u_sys.u_remote1.engine.queue_frame(frame);
    end
  endtask

  task automatic bsp_traffic();
    for (int k = 0; k < FRAMES_PER_NODE; k++) begin
      random_gap();
      u_sys.send_request(u_sys.random_any_frame(BSP_NODE, DLC_MAX));
    end
  endtask

  function automatic bit all_sent();
    return (u_sys.u_remote0.engine.sent.size() == FRAMES_PER_NODE)
        && (u_sys.u_remote1.engine.sent.size() == FRAMES_PER_NODE)
        && (u_sys.bsp_sent.size() == FRAMES_PER_NODE);
  endfunction

  // In order, the frames a node must have received: every frame on the bus another node sent
  task automatic check_received(input string who, input can_frame received[$]);
    can_frame expected[$];
    int mismatches;
    foreach (u_sys.bus_log.frame[i]) begin
      if (u_sys.bus_log.sender[i] != who) expected.push_back(u_sys.bus_log.frame[i]);
    end
    u_sys.check_value({who, ": frames received"}, received.size(), expected.size());
    mismatches = 0;
    for (int i = 0; (i < expected.size()) && (i < received.size()); i++) begin
      if (!received[i].equals(expected[i])) begin
        mismatches++;
        u_sys.fail($sformatf(
                   "%s: frame %0d received %s, on the bus %s",
                   who,
                   i,
                   received[i].to_string(),
                   expected[i].to_string()
                   ));
      end
    end
    u_sys.check_value({who, ": frames received that differ"}, mismatches, 0);
  endtask

  task automatic check_sent(input string who, input can_frame sent[$], input can_frame queued[$]);
    u_sys.check_value({who, ": frames sent"}, sent.size(), queued.size());
    for (int i = 0; (i < sent.size()) && (i < queued.size()); i++) begin
      u_sys.cases++;
      if (!sent[i].equals(queued[i])) begin
        u_sys.fail(
            $sformatf(
            "%s: frame %0d sent %s, queued %s", who, i, sent[i].to_string(), queued[i].to_string()
            ));
      end
    end
  endtask

  initial begin
    int waited_bits;
    int frame_errors;
    int lost_frames;
    int remote_sent;
    int delivered;
    int seen_by_remotes;
    string loop_figure;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    choose_offsets();
    #1;
    u_sys.u_harness.set_dut_delays(PIECE_NS, PIECE_NS);
    u_sys.u_harness.set_dut_cable(PIECE_NS);
    for (int remote = 0; remote < REMOTES; remote++) begin
      u_sys.u_harness.set_remote_delays(remote, PIECE_NS, PIECE_NS);
      u_sys.u_harness.set_remote_cable(remote, PIECE_NS);
    end
    u_sys.u_harness.guard_dut_rxd();
    u_sys.u_remote0.set_ppm(remote_ppm[0]);
    u_sys.u_remote1.set_ppm(remote_ppm[1]);
    u_sys.open_traces(outdir);
    u_sys.bring_up(8'(olive_sync_pkg::MODE_NORMAL));

    fork
      remote_traffic(0);
      remote_traffic(1);
      bsp_traffic();
    join_none
    waited_bits = 0;
    while (!all_sent() && (waited_bits < TRAFFIC_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited_bits++;
    end
    if (!all_sent()) u_sys.fail("traffic did not finish");
    #(BIT_NS * END_WAIT_BITS * 1ns);
    u_sys.close_traces(outdir);

    check_sent("remote0", u_sys.u_remote0.engine.sent, remote_queued[0]);
    check_sent("remote1", u_sys.u_remote1.engine.sent, remote_queued[1]);
    check_sent("olive_bsp", u_sys.bsp_sent, u_sys.bsp_queued);
    check_received("remote0", u_sys.u_remote0.engine.received);
    check_received("remote1", u_sys.u_remote1.engine.received);
    check_received("olive_bsp", u_sys.bsp_received);
    u_sys.check_value("frames on the bus", u_sys.bus_log.size(), NODES * FRAMES_PER_NODE);
    u_sys.check_value("olive_bsp statuses SENT", u_sys.status_count[olive_bsp_pkg::TXS_SENT],
                      FRAMES_PER_NODE);
    u_sys.check_value("olive_bsp statuses other than SENT",
                      u_sys.status_count.size() - (u_sys.status_count.exists(olive_bsp_pkg::TXS_SENT
                      ) ? 1 : 0), 0);
    u_sys.check_value("olive_bsp FC_TX_SUCCESS", u_sys.fc_count[olive_bsp_pkg::FC_TX_SUCCESS],
                      FRAMES_PER_NODE);
    u_sys.check_value("olive_bsp FC_RX_SUCCESS", u_sys.fc_count[olive_bsp_pkg::FC_RX_SUCCESS],
                      2 * FRAMES_PER_NODE);
    u_sys.check_value("olive_bsp error events", u_sys.err_events, 0);
    u_sys.check_value("olive_bsp receive overruns", u_sys.overruns, 0);
    // olive_sync compares every driven bit; arbitration and ACK masking are the bit-stream
    // layer's, so each own ACK slot and each lost arbitration is one bit error strobe
    u_sys.check_value("olive_sync bit errors (own ACK slots and arbitration losses)",
                      u_sys.sync_bit_errors, u_sys.bsp_sent.size() + u_sys.arb_losses);
    u_sys.check_value("olive_bsp start-of-frame strobes", u_sys.sof_strobes,
                      NODES * FRAMES_PER_NODE);
    u_sys.check_value("olive_bsp end-of-frame strobes", u_sys.eof_strobes, NODES * FRAMES_PER_NODE);
    u_sys.check_value("remote0 errors", u_sys.u_remote0.engine.error_count, 0);
    u_sys.check_value("remote1 errors", u_sys.u_remote1.engine.error_count, 0);

    frame_errors = u_sys.err_events + u_sys.u_remote0.engine.error_count
        + u_sys.u_remote1.engine.error_count;
    remote_sent = u_sys.u_remote0.engine.sent.size() + u_sys.u_remote1.engine.sent.size();
    delivered = u_sys.bsp_received.size();
    seen_by_remotes = 0;
    foreach (u_sys.bsp_sent[i]) begin
      foreach (u_sys.u_remote0.engine.received[j]) begin
        if (u_sys.u_remote0.engine.received[j].equals(u_sys.bsp_sent[i])) seen_by_remotes++;
      end
      foreach (u_sys.u_remote1.engine.received[j]) begin
        if (u_sys.u_remote1.engine.received[j].equals(u_sys.bsp_sent[i])) seen_by_remotes++;
      end
    end
    lost_frames = (3 * FRAMES_PER_NODE - u_sys.bus_log.size()) + (remote_sent - delivered)
        + (2 * u_sys.bsp_sent.size() - seen_by_remotes) + u_sys.overruns;
    $display("FIGURE %s frame_errors=%0d (target 0) lost_frames=%0d (target 0)", NAME,
             frame_errors, lost_frames);
    $display("FIGURE %s remote_frames_sent=%0d delivered_to_olive_bsp_host=%0d", NAME, remote_sent,
             delivered);
    $display("FIGURE %s olive_bsp_frames_sent=%0d seen_by_remotes=%0d of %0d", NAME,
             u_sys.bsp_sent.size(), seen_by_remotes, 2 * u_sys.bsp_sent.size());
    loop_figure =
        $sformatf("round_trip=%0.0f ns arbitration_losses=%0d", ROUND_TRIP_NS, u_sys.arb_losses);
    $display("FIGURE %s seed=%s remote_ppm=%0d/%0d apart_ppm=%0d (pair tolerance %0d) %s", NAME,
             SEED_NAME[seed_row], int'(remote_ppm[0]), int'(remote_ppm[1]), int'(remote_apart_ppm),
             int'(PAIR_TOLERANCE_PPM), loop_figure);
    $display("FIGURE %s remote_limited_resyncs=%0d/%0d", NAME, u_sys.u_remote0.limited_resyncs,
             u_sys.u_remote1.limited_resyncs);
    $display("RESULT %s cases=%0d errors=%0d", NAME, u_sys.cases, u_sys.errors);
    if (u_sys.errors == 0) $finish;
    else $fatal(1, "%s failed", NAME);
  end

endmodule
