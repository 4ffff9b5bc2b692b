// Arbitration contest between the node behind olive_sync and a remote node: a lead frame, then
// a pair of frames whose identifiers first differ late, queued by both during the lead frame so
// that they start together; checks who lost, where, and the order of the frames on the bus.
package olive_sync_tb_contest_pkg;
  import olive_sync_tb_can_pkg::*;

  localparam int FRAMES_PER_ROUND = 3;
  localparam int PAIR_KINDS = 6;

  class arbitration_contest;
    can_node_engine dut_node;
    can_node_engine remote_node;
    can_trace_log log;
    real bit_ns;
    int lead_id;
    int contest_dlc_max;
    int lead_start_bits;
    int frame_wait_bits;
    int poll_ns;
    // What went wrong in the last round, for the bench's own error handling
    string failures[$];
    // The lead frame never started: the round ended without its checks
    bit aborted;

    function new(input can_node_engine dut_engine, input can_node_engine remote_engine,
                 input can_trace_log trace_log, input real bit_length_ns, input int lead_frame_id,
                 input int dlc_max, input int start_bits, input int wait_bits,
                 input int poll_step_ns);
      dut_node = dut_engine;
      remote_node = remote_engine;
      log = trace_log;
      bit_ns = bit_length_ns;
      lead_id = lead_frame_id;
      contest_dlc_max = dlc_max;
      lead_start_bits = start_bits;
      frame_wait_bits = wait_bits;
      poll_ns = poll_step_ns;
      aborted = 1'b0;
    endfunction

    function void fail(input string what);
      failures.push_back(what);
    endfunction

    // A contest pair whose identifiers first differ late: the winner frame has the dominant bit
    function void make_pair(input int kind, output can_frame winner, output can_frame loser);
      int base_id;
      int ext_id;
      int dlc_winner;
      int dlc_loser;
      base_id = $urandom_range(ID_BASE_LEGAL_MAX - 1, 0) & ~1;
      ext_id = (base_id << ID_EXT_BITS) | ($urandom_range((1 << ID_EXT_BITS) - 1, 0) & ~1);
      dlc_winner = $urandom_range(contest_dlc_max, 0);
      dlc_loser = $urandom_range(contest_dlc_max, 0);
      case (kind)
        // Base frames, last identifier bit
        0: begin
          winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
          loser  = make_frame(1'b0, base_id | 1, 1'b0, dlc_loser, {$urandom(), $urandom()});
        end
        // Base data frame against the remote frame of the same identifier: RTR
        1: begin
          winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
          loser  = make_frame(1'b0, base_id, 1'b1, 0, '0);
        end
        // Base data frame against an extended frame of the same base identifier: RTR against SRR
        2: begin
          winner = make_frame(1'b0, base_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
          loser  = make_frame(1'b1, ext_id, 1'b0, dlc_loser, {$urandom(), $urandom()});
        end
        // Base remote frame against an extended frame of the same base identifier: IDE
        3: begin
          winner = make_frame(1'b0, base_id, 1'b1, 0, '0);
          loser  = make_frame(1'b1, ext_id, 1'b0, dlc_loser, {$urandom(), $urandom()});
        end
        // Extended frames, last identifier bit
        4: begin
          winner = make_frame(1'b1, ext_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
          loser  = make_frame(1'b1, ext_id | 1, 1'b0, dlc_loser, {$urandom(), $urandom()});
        end
        // Extended data frame against the extended remote frame of the same identifier: RTR
        default: begin
          winner = make_frame(1'b1, ext_id, 1'b0, dlc_winner, {$urandom(), $urandom()});
          loser  = make_frame(1'b1, ext_id, 1'b1, 0, '0);
        end
      endcase
    endfunction

    // First unstuffed bit where the two frames differ
    function int first_difference(input can_frame first, input can_frame second);
      bit first_bits [$];
      bit second_bits[$];
      first.unstuffed_bits(first_bits);
      second.unstuffed_bits(second_bits);
      for (int i = 0; i < first_bits.size() && i < second_bits.size(); i++) begin
        if (first_bits[i] != second_bits[i]) return i;
      end
      return -1;
    endfunction

    static function string node_name(input bit is_dut);
      return is_dut ? "dut" : "remote";
    endfunction

    // Waits until both nodes have nothing to send and the bus is idle
    task wait_quiet(input int frames);
      int waited_ns;
      waited_ns = 0;
      while (!(remote_node.quiet() && dut_node.quiet())) begin
        #(poll_ns * 1ns);
        waited_ns += poll_ns;
        if (waited_ns > bit_ns * frame_wait_bits * frames) begin
          fail($sformatf(
               "traffic did not finish (remote %s, dut %s)",
               remote_node.state.name(),
               dut_node.state.name()
               ));
          return;
        end
      end
    endtask

    // One contest: the leader sends a frame, during which both queue their contest frames; both
    // start at the first bit of bus idle after it, the other node late by the loop delay
    task run(input bit dut_leads, input bit dut_wins, input int kind);
      can_frame winner_frame;
      can_frame loser_frame;
      can_frame lead_frame;
      can_node_engine leader;
      can_node_engine winner;
      can_node_engine loser;
      int lost_before_winner;
      int lost_before_loser;
      int log_before;
      int expected_index;
      int waited_ns;
      int dut_errors_before;
      int remote_errors_before;
      failures.delete();
      aborted = 1'b0;
      make_pair(kind, winner_frame, loser_frame);
      expected_index = first_difference(winner_frame, loser_frame);
      lead_frame = make_frame(1'b0, lead_id, 1'b0, 0, '0);
      leader = dut_leads ? dut_node : remote_node;
      winner = dut_wins ? dut_node : remote_node;
      loser = dut_wins ? remote_node : dut_node;
      lost_before_winner = winner.arbitration_lost;
      lost_before_loser = loser.arbitration_lost;
      log_before = log.size();
      dut_errors_before = dut_node.error_count;
      remote_errors_before = remote_node.error_count;
      leader.queue_frame(lead_frame);
      waited_ns = 0;
      while (!(leader.transmitting() && (leader.tx_pos > lead_start_bits))) begin
        #(poll_ns * 1ns);
        waited_ns += poll_ns;
        if (waited_ns > bit_ns * frame_wait_bits) begin
          fail("lead frame did not start");
          aborted = 1'b1;
          return;
        end
      end
      winner.queue_frame(winner_frame);
      loser.queue_frame(loser_frame);
      wait_quiet(FRAMES_PER_ROUND);
      if (loser.arbitration_lost != lost_before_loser + 1) begin
        fail($sformatf(
             "%s did not lose arbitration once (%0d)",
             loser.name,
             loser.arbitration_lost - lost_before_loser
             ));
      end else if ((loser.lost_at_index != expected_index) || !loser.lost_frame.equals(
              loser_frame
          )) begin
        fail($sformatf(
             "%s lost at bit %0d, expected bit %0d", loser.name, loser.lost_at_index, expected_index
             ));
      end
      if (winner.arbitration_lost != lost_before_winner) begin
        fail($sformatf("%s lost arbitration with the winning frame", winner.name));
      end
      if (log.size() != log_before + FRAMES_PER_ROUND) begin
        fail($sformatf(
             "%0d frames completed, expected %0d", log.size() - log_before, FRAMES_PER_ROUND));
      end else begin
        if (!log.frame[log_before].equals(
                lead_frame
            ) || (log.sender[log_before] != leader.name)) begin
          fail("lead frame not first");
        end
        if (!log.frame[log_before+1].equals(
                winner_frame
            ) || (log.sender[log_before+1] != winner.name)) begin
          fail($sformatf("winner frame %s not second", winner_frame.to_string()));
        end
        if (!log.frame[log_before+2].equals(
                loser_frame
            ) || (log.sender[log_before+2] != loser.name)) begin
          fail($sformatf("loser frame %s not third", loser_frame.to_string()));
        end
      end
      if (dut_node.error_count != dut_errors_before) fail("errors seen by the DUT's node");
      if (remote_node.error_count != remote_errors_before) fail("errors seen by the remote");
    endtask
  endclass

endpackage
