// System test: olive_bsp and both remote nodes (+0.4 % and -0.4 %, 1.0 us round trip) queue one
// frame each during a blocking frame, so that all three start in the same bit after it. The
// identifiers share a random prefix of the arbitration field; the lowest wins every contest.
`timescale 1ns / 1ps
module tb_sys_arbitration;
  import olive_sync_tb_can_pkg::*;

  localparam string NAME = "tb_sys_arbitration";
  localparam int ROUNDS = 16;
  localparam int NODES = 3;
  localparam int BSP_NODE = 0;
  localparam int REMOTES = 2;
  // 0.8 % apart: within the oscillator tolerance of the default timing (SJW 3 of 16 quanta)
  localparam real REMOTE_PPM[REMOTES] = '{4_000.0, -4_000.0};
  localparam real ROUND_TRIP_NS = 1000.0;
  localparam int LOOP_PIECES = 4;
  localparam real PIECE_NS = ROUND_TRIP_NS / 2.0 / LOOP_PIECES;
  localparam real BIT_NS = 2000.0;
  localparam int DLC_MAX = 8;
  localparam int BASE_BITS = 11;
  localparam int EXT_BITS = 18;
  localparam int NODE_BITS = 2;
  // Prefix of the base identifier shared by every contender; below it the bits are random
  localparam int PREFIX_MIN = 4;
  // Base identifiers with the seven most significant bits recessive are not allowed
  localparam int BASE_TOP_BITS = 7;
  localparam int ROUND_WAIT_BITS = 2_000;
  localparam int START_WAIT_BITS = 200;
  localparam int END_WAIT_BITS = 40;
  // A frame queued at the SOF of another may join it from the first identifier bit
  localparam int BLOCKER_LEAD_BITS = 3;
  localparam longint WATCHDOG_CLOCKS = 8_000_000;

  olive_sys_tb_system #(
      .NAME           (NAME),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS)
  ) u_sys ();

  int seed;
  string outdir;
  int contests;
  int lowest_won;
  int expected_bsp_losses;
  int expected_remote_losses[REMOTES];

  function automatic can_node_engine remote_engine(input int remote);
    return (remote == 0) ? u_sys.u_remote0.engine : u_sys.u_remote1.engine;
  endfunction

  function automatic string node_name(input int node);
    return (node == BSP_NODE) ? "olive_bsp" : $sformatf("remote%0d", node - 1);
  endfunction

  // ISO 11898-1 arbitration field as sent: base identifier, then RTR and IDE (base format) or
  // SRR, IDE, identifier extension and RTR (extended format); dominant 0 wins
  function automatic void arbitration_bits(input can_frame frame, ref bit bits[$]);
    int base_id;
    bits.delete();
    base_id = frame.extended ? int'(frame.id >> EXT_BITS) : int'(frame.id);
    for (int i = BASE_BITS - 1; i >= 0; i--) bits.push_back(base_id[i]);
    if (frame.extended) begin
      bits.push_back(1'b1);
      bits.push_back(1'b1);
      for (int i = EXT_BITS - 1; i >= 0; i--) bits.push_back(frame.id[i]);
      bits.push_back(frame.remote);
    end else begin
      bits.push_back(frame.remote);
      bits.push_back(1'b0);
    end
  endfunction

  // 1 when frame a wins the arbitration against frame b
  function automatic bit wins(input can_frame a, input can_frame b);
    bit bits_a[$];
    bit bits_b[$];
    arbitration_bits(a, bits_a);
    arbitration_bits(b, bits_b);
    for (int i = 0; (i < bits_a.size()) && (i < bits_b.size()); i++) begin
      if (bits_a[i] != bits_b[i]) return (bits_a[i] == 1'b0);
    end
    return 1'b0;
  endfunction

  // One contender per node: the shared prefix of the base identifier, random bits below it;
  // the node number in the two low identifier bits keeps the identifiers apart
  function automatic can_frame contender(input int node, input int shared_base, input int prefix,
                                         input int shared_ext);
    bit extended;
    int base_id;
    int ext_id;
    int id;
    int below;
    extended = ($urandom_range(1, 0) == 1);
    below = BASE_BITS - prefix;
    base_id = (shared_base & ~((1 << below) - 1)) | (int'($urandom()) & ((1 << below) - 1));
    if (!extended) base_id = (base_id & ~((1 << NODE_BITS) - 1)) | node;
    if ((base_id >> (BASE_BITS - BASE_TOP_BITS)) == ((1 << BASE_TOP_BITS) - 1)) begin
      base_id &= ~(1 << (BASE_BITS - BASE_TOP_BITS));
    end
    // Extended contenders share the upper half of the extension as well
    ext_id = (shared_ext & ~((1 << (EXT_BITS / 2)) - 1))
        | (int'($urandom()) & ((1 << (EXT_BITS / 2)) - 1));
    ext_id = (ext_id & ~((1 << NODE_BITS) - 1)) | node;
    id = extended ? ((base_id << EXT_BITS) | ext_id) : base_id;
    return make_frame(
        extended,
        id,
        ($urandom_range(
            3, 0
        ) == 0),
        int'($urandom_range(
            DLC_MAX, 0
        )),
        {
          $urandom(), $urandom()
        }
    );
  endfunction

  function automatic bit sent_all(input int bsp_target, input int remote_target[REMOTES]);
    if (u_sys.bsp_sent.size() < bsp_target) return 1'b0;
    for (int r = 0; r < REMOTES; r++) begin
      if (remote_engine(r).sent.size() < remote_target[r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic contest_round(input int round);
    int blocker_remote;
    can_frame blocker;
    can_frame frames[NODES];
    int order[$];
    int shared_base;
    int shared_ext;
    int prefix;
    int bus_first;
    int bsp_target;
    int remote_target[REMOTES];
    int waited;
    string what;
    what = $sformatf("round %0d", round);
    blocker_remote = round % REMOTES;
    prefix = int'($urandom_range(BASE_BITS, PREFIX_MIN));
    shared_base = int'($urandom_range((1 << BASE_BITS) - 1, 0));
    shared_ext = int'($urandom_range((1 << EXT_BITS) - 1, 0));
    for (int node = 0; node < NODES; node++) begin
      frames[node] = contender(node, shared_base, prefix, shared_ext);
    end
    // Expected bus order: each next frame is the lowest of those still queued
    for (int k = 0; k < NODES; k++) begin
      int best;
      best = -1;
      for (int node = 0; node < NODES; node++) begin
        bit taken;
        taken = 1'b0;
        foreach (order[i]) if (order[i] == node) taken = 1'b1;
        if (!taken && ((best < 0) || wins(frames[node], frames[best]))) best = node;
      end
      order.push_back(best);
    end
    foreach (order[i]) begin
      if (order[i] == BSP_NODE) expected_bsp_losses += i;
      else expected_remote_losses[order[i]-1] += i;
    end
    bus_first  = u_sys.bus_log.size();
    bsp_target = u_sys.bsp_sent.size() + 1;
    for (int r = 0; r < REMOTES; r++) remote_target[r] = remote_engine(r).sent.size() + 1;
    remote_target[blocker_remote]++;
    // The blocking frame, a base frame of the remote's own low bits
    blocker = make_frame(
        1'b0,
        (int'($urandom_range(
            11'h7EF, 0
        )) & ~3) | (blocker_remote + 1),
        1'b0,
        int'($urandom_range(
            DLC_MAX, 0
        )),
        {
          $urandom(), $urandom()
        }
    );
    remote_engine(blocker_remote).queue_frame(blocker);
    waited = 0;
    while ((remote_engine(
        blocker_remote
    ).state != ST_FRAME) && (waited < START_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited++;
    end
    if (remote_engine(blocker_remote).state != ST_FRAME) u_sys.fail({what, ": no blocking frame"});
    // Past the SOF every node is a receiver of the blocking frame: during it every node queues
    // its contender, which then waits for the intermission
    #(BLOCKER_LEAD_BITS * BIT_NS * 1ns);
    for (int r = 0; r < REMOTES; r++) remote_engine(r).queue_frame(frames[r+1].copy());
    u_sys.send_request(frames[BSP_NODE]);
    waited = 0;
    while (!sent_all(
        bsp_target, remote_target
    ) && (waited < ROUND_WAIT_BITS)) begin
      #(BIT_NS * 1ns);
      waited++;
    end
    #(BIT_NS * END_WAIT_BITS * 1ns);
    u_sys.check_value({what, ": frames on the bus"}, u_sys.bus_log.size() - bus_first, NODES + 1);
    if (u_sys.bus_log.size() - bus_first != NODES + 1) return;
    u_sys.cases++;
    if (!u_sys.bus_log.frame[bus_first].equals(blocker)) u_sys.fail({what, ": blocking frame"});
    for (int k = 0; k < NODES; k++) begin
      can_frame got;
      string sender;
      got = u_sys.bus_log.frame[bus_first+1+k];
      sender = u_sys.bus_log.sender[bus_first+1+k];
      u_sys.cases++;
      if (k < NODES - 1) contests++;
      if (!got.equals(frames[order[k]]) || (sender != node_name(order[k]))) begin
        u_sys.fail($sformatf(
                   "%s: frame %0d on the bus %s from %s, expected %s from %s",
                   what,
                   k,
                   got.to_string(),
                   sender,
                   frames[order[k]].to_string(),
                   node_name(
                       order[k]
                   )
                   ));
      end else if (k < NODES - 1) begin
        lowest_won++;
      end
    end
  endtask

  // In order, the frames a node must have received: every frame on the bus another node sent,
  // each once
  task automatic check_received(input string who, input can_frame received[$]);
    can_frame expected[$];
    int mismatches;
    foreach (u_sys.bus_log.frame[i]) begin
      if (u_sys.bus_log.sender[i] != who) expected.push_back(u_sys.bus_log.frame[i]);
    end
    u_sys.check_value({who, ": frames received"}, received.size(), expected.size());
    mismatches = 0;
    for (int i = 0; (i < expected.size()) && (i < received.size()); i++) begin
      if (!received[i].equals(expected[i])) mismatches++;
    end
    u_sys.check_value({who, ": frames received that differ"}, mismatches, 0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    contests = 0;
    lowest_won = 0;
    expected_bsp_losses = 0;
    for (int r = 0; r < REMOTES; r++) expected_remote_losses[r] = 0;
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
    u_sys.bring_up(8'(olive_sync_pkg::MODE_NORMAL));
    for (int round = 0; round < ROUNDS; round++) contest_round(round);
    u_sys.close_traces(outdir);
    check_received("remote0", u_sys.u_remote0.engine.received);
    check_received("remote1", u_sys.u_remote1.engine.received);
    check_received("olive_bsp", u_sys.bsp_received);
    u_sys.check_value("olive_bsp arbitration losses", u_sys.arb_losses, expected_bsp_losses);
    u_sys.check_value("remote0 arbitration losses", u_sys.u_remote0.engine.arbitration_lost,
                      expected_remote_losses[0]);
    u_sys.check_value("remote1 arbitration losses", u_sys.u_remote1.engine.arbitration_lost,
                      expected_remote_losses[1]);
    u_sys.check_value("olive_bsp error events", u_sys.err_events, 0);
    u_sys.check_value("olive_bsp receive overruns", u_sys.overruns, 0);
    u_sys.check_value("olive_bsp statuses other than SENT",
                      u_sys.status_count.size() - (u_sys.status_count.exists(olive_bsp_pkg::TXS_SENT
                      ) ? 1 : 0), 0);
    u_sys.check_value("remote0 errors", u_sys.u_remote0.engine.error_count, 0);
    u_sys.check_value("remote1 errors", u_sys.u_remote1.engine.error_count, 0);
    u_sys.check_value("olive_sync bit errors (own ACK slots and arbitration losses)",
                      u_sys.sync_bit_errors, u_sys.bsp_sent.size() + u_sys.arb_losses);
    $display("FIGURE %s lowest_identifier_won=%0d of %0d contests (target all)", NAME, lowest_won,
             contests);
    $display("FIGURE %s olive_bsp_arbitration_losses=%0d (expected %0d) remote=%0d/%0d (%0d/%0d)",
             NAME, u_sys.arb_losses, expected_bsp_losses, u_sys.u_remote0.engine.arbitration_lost,
             u_sys.u_remote1.engine.arbitration_lost, expected_remote_losses[0],
             expected_remote_losses[1]);
    $display("FIGURE %s frames_on_bus=%0d received_by_olive_bsp_host=%0d remote_ppm=%0d/%0d", NAME,
             u_sys.bus_log.size(), u_sys.bsp_received.size(), int'(REMOTE_PPM[0]),
             int'(REMOTE_PPM[1]));
    $display("RESULT %s cases=%0d errors=%0d", NAME, u_sys.cases, u_sys.errors);
    if (u_sys.errors == 0) $finish;
    else $fatal(1, "%s failed", NAME);
  end

endmodule
