// System test: olive_bsp's host queue against one remote node at a time, first at +1 % and then
// at -1 %, 1.0 us round-trip loop delay, 500 kbit/s, random frames of both formats, data and
// remote, DLC 0 .. 8; then back-to-back frames from olive_bsp's queue with the intermission counted.
`timescale 1ns / 1ps
module tb_sys_offsets;
  import olive_sync_tb_can_pkg::*;

  localparam string NAME = "tb_sys_offsets";
  localparam int FRAMES_PER_NODE = 10;
  // Lengths of eight bytes at most here; tb_sys_traffic sends DLC 9 .. 15 too
  localparam int DLC_MAX = 8;
  localparam int BSP_NODE = 0;
  localparam int REMOTES = 2;
  localparam real REMOTE_PPM[REMOTES] = '{10_000.0, -10_000.0};
  localparam real ROUND_TRIP_NS = 1000.0;
  localparam int LOOP_PIECES = 4;
  localparam real PIECE_NS = ROUND_TRIP_NS / 2.0 / LOOP_PIECES;
  localparam real BIT_NS = 2000.0;
  localparam int GAP_MAX_NS = 300_000;
  localparam int END_WAIT_BITS = 40;
  localparam int PHASE_WAIT_BITS = 30_000;
  localparam int INTEGRATE_WAIT_BITS = 40;
  localparam int BACK_TO_BACK_FRAMES = 4;
  // ISO 11898-1, interframe space: three intermission bits between queued frames
  localparam int INTERMISSION_BITS_TARGET = 3;
  localparam longint WATCHDOG_CLOCKS = 8_000_000;

  olive_sys_tb_system #(
      .NAME           (NAME),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS)
  ) u_sys ();

  can_frame remote_queued[REMOTES][$];
  int seed;
  string outdir;
  int frame_errors;
  int lost_frames;
  int remote_sent_total;
  int delivered_total;
  int bsp_sent_total;
  int seen_total;

  task automatic random_gap();
    if ($urandom_range(3, 0) != 0) #(real'($urandom_range(GAP_MAX_NS, 0)) * 1ns);
  endtask

  function automatic can_node_engine remote_engine(input int remote);
    return (remote == 0) ? u_sys.u_remote0.engine : u_sys.u_remote1.engine;
  endfunction

  task automatic remote_traffic(input int remote);
    can_frame frame;
    for (int k = 0; k < FRAMES_PER_NODE; k++) begin
      random_gap();
      frame = u_sys.random_any_frame(remote + 1, DLC_MAX);
      remote_queued[remote].push_back(frame.copy());
      remote_engine(remote).queue_frame(frame);
    end
  endtask

  task automatic bsp_traffic(input int frames);
    for (int k = 0; k < frames; k++) begin
      random_gap();
      u_sys.send_request(u_sys.random_any_frame(BSP_NODE, DLC_MAX));
    end
  endtask

  task automatic wait_remote_integrated(input int remote);
    int waited;
    waited = 0;
    while ((remote_engine(
        remote
    ).state != ST_IDLE) && (waited < INTEGRATE_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited++;
    end
    if (remote_engine(remote).state != ST_IDLE) u_sys.fail("remote did not integrate");
  endtask

  function automatic bit frames_equal(input can_frame got[$], input int got_from,
                                      input can_frame want[$]);
    if (got.size() - got_from != want.size()) return 1'b0;
    foreach (want[i]) if (!got[got_from+i].equals(want[i])) return 1'b0;
    return 1'b1;
  endfunction

  // Traffic between olive_bsp and one remote, the other off the bus
  task automatic offset_phase(input int remote);
    can_frame from_bsp[$];
    can_frame from_remote[$];
    can_node_engine engine;
    int bus_first;
    int bsp_sent_first;
    int bsp_received_first;
    int remote_sent_first;
    int remote_received_first;
    int waited_bits;
    int errors_before;
    string what;
    what = $sformatf("remote%0d at %0d ppm", remote, int'(REMOTE_PPM[remote]));
    engine = remote_engine(remote);
    bus_first = u_sys.bus_log.size();
    bsp_sent_first = u_sys.bsp_sent.size();
    bsp_received_first = u_sys.bsp_received.size();
    remote_sent_first = engine.sent.size();
    remote_received_first = engine.received.size();
    errors_before = engine.error_count + u_sys.err_events;
    fork
      remote_traffic(remote);
      bsp_traffic(FRAMES_PER_NODE);
    join_none
    waited_bits = 0;
    while (((engine.sent.size() - remote_sent_first < FRAMES_PER_NODE)
            || (u_sys.bsp_sent.size() - bsp_sent_first < FRAMES_PER_NODE))
           && (waited_bits < PHASE_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited_bits++;
    end
    #(BIT_NS * END_WAIT_BITS * 1ns);
    for (int i = bus_first; i < u_sys.bus_log.size(); i++) begin
      if (u_sys.bus_log.sender[i] == "olive_bsp") from_bsp.push_back(u_sys.bus_log.frame[i]);
      else from_remote.push_back(u_sys.bus_log.frame[i]);
    end
    u_sys.cases++;
    if (!frames_equal(engine.sent, remote_sent_first, remote_queued[remote])) begin
      u_sys.fail({what, ": frames sent differ from those queued"});
    end
    u_sys.check_value({what, ": olive_bsp frames sent"}, u_sys.bsp_sent.size() - bsp_sent_first,
                      FRAMES_PER_NODE);
    u_sys.cases++;
    if (!frames_equal(u_sys.bsp_received, bsp_received_first, from_remote)) begin
      u_sys.fail({what, ": olive_bsp's host did not get the remote's frames in order"});
    end
    u_sys.cases++;
    if (!frames_equal(engine.received, remote_received_first, from_bsp)) begin
      u_sys.fail({what, ": the remote did not get olive_bsp's frames in order"});
    end
    u_sys.check_value({what, ": frame errors"},
                      engine.error_count + u_sys.err_events - errors_before, 0);
    frame_errors += engine.error_count + u_sys.err_events - errors_before;
    remote_sent_total += engine.sent.size() - remote_sent_first;
    delivered_total += u_sys.bsp_received.size() - bsp_received_first;
    bsp_sent_total += u_sys.bsp_sent.size() - bsp_sent_first;
    seen_total += engine.received.size() - remote_received_first;
    lost_frames += (2 * FRAMES_PER_NODE - (u_sys.bus_log.size() - bus_first))
        + (engine.sent.size() - remote_sent_first - (u_sys.bsp_received.size()
        - bsp_received_first)) + (u_sys.bsp_sent.size() - bsp_sent_first - (engine.received.size()
        - remote_received_first));
  endtask

  // Frames queued at once in olive_bsp: each next SOF after exactly three intermission bits
  task automatic back_to_back();
    int gaps_first;
    int sent_first;
    int waited_bits;
    // The bus is quiet: the gap after the last frame of the traffic phases is not counted
    u_sys.gap_counting = 1'b0;
    gaps_first = u_sys.own_gaps.size();
    sent_first = u_sys.bsp_sent.size();
    fork
      for (int k = 0; k < BACK_TO_BACK_FRAMES; k++) begin
        u_sys.send_request(u_sys.random_any_frame(BSP_NODE, DLC_MAX));
      end
    join_none
    waited_bits = 0;
    while ((u_sys.bsp_sent.size() - sent_first < BACK_TO_BACK_FRAMES)
           && (waited_bits < PHASE_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited_bits++;
    end
    #(BIT_NS * END_WAIT_BITS * 1ns);
    u_sys.check_value("back-to-back frames sent", u_sys.bsp_sent.size() - sent_first,
                      BACK_TO_BACK_FRAMES);
    u_sys.check_value("back-to-back gaps", u_sys.own_gaps.size() - gaps_first,
                      BACK_TO_BACK_FRAMES - 1);
    for (int i = gaps_first; i < u_sys.own_gaps.size(); i++) begin
      u_sys.check_value($sformatf(
                        "intermission bits before back-to-back frame %0d", i - gaps_first + 1),
                        u_sys.own_gaps[i], INTERMISSION_BITS_TARGET);
      $display("FIGURE %s back_to_back_intermission_bits=%0d (target %0d)", NAME,
               u_sys.own_gaps[i], INTERMISSION_BITS_TARGET);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    frame_errors = 0;
    lost_frames = 0;
    remote_sent_total = 0;
    delivered_total = 0;
    bsp_sent_total = 0;
    seen_total = 0;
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
    u_sys.u_remote1.pause_node();
    u_sys.open_traces(outdir);
    u_sys.bring_up(8'(olive_sync_pkg::MODE_NORMAL));
    wait_remote_integrated(0);
    offset_phase(0);
    u_sys.u_remote0.pause_node();
    u_sys.u_remote1.resume_node();
    wait_remote_integrated(1);
    offset_phase(1);
    back_to_back();
    u_sys.close_traces(outdir);
    u_sys.check_value("olive_bsp error events", u_sys.err_events, 0);
    u_sys.check_value("olive_bsp receive overruns", u_sys.overruns, 0);
    u_sys.check_value("olive_bsp statuses other than SENT",
                      u_sys.status_count.size() - (u_sys.status_count.exists(olive_bsp_pkg::TXS_SENT
                      ) ? 1 : 0), 0);
    u_sys.check_value("olive_sync bit errors (own ACK slots and arbitration losses)",
                      u_sys.sync_bit_errors, u_sys.bsp_sent.size() + u_sys.arb_losses);
    $display("FIGURE %s frame_errors=%0d (target 0) lost_frames=%0d (target 0)", NAME,
             frame_errors, lost_frames + u_sys.overruns);
    $display("FIGURE %s remote_frames_sent=%0d delivered_to_olive_bsp_host=%0d", NAME,
             remote_sent_total, delivered_total);
    $display("FIGURE %s olive_bsp_frames_sent=%0d seen_by_remotes=%0d", NAME, bsp_sent_total,
             seen_total);
    $display("FIGURE %s remote_ppm=%0d then %0d round_trip=%0.0f ns arbitration_losses=%0d", NAME,
             int'(REMOTE_PPM[0]), int'(REMOTE_PPM[1]), ROUND_TRIP_NS, u_sys.arb_losses);
    $display("RESULT %s cases=%0d errors=%0d", NAME, u_sys.cases, u_sys.errors);
    if (u_sys.errors == 0) $finish;
    else $fatal(1, "%s failed", NAME);
  end

endmodule
