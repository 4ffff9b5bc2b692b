// Named scenarios of the olive_bsp top bench. Each drives the environment and adds its own
// checks from the specification and ISO 11898-1 on top of the clock-by-clock model comparison.
`timescale 1ns / 1ps
package olive_bsp_tb_scenarios_pkg;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;
  import olive_bsp_tb_node_pkg::*;
  import olive_bsp_tb_ref_pkg::*;
  import olive_bsp_tb_env_pkg::*;

  class bench_scenarios;
    bench_env env;
    int frame_budget;

    function new(input bench_env environment);
      env = environment;
      frame_budget = 64;
    endfunction

    // The design package's constants and codes against ISO 11898-1 and the specification's
    // tables
    function void package_constants();
      env.check(CRC_POLY == CAN_CRC_POLY && CRC_INIT == CAN_CRC_INIT, "package: CRC-15");
      env.check(
          STUFF_WIDTH == CAN_STUFF_WIDTH && EOF_BITS == CAN_EOF_BITS &&
                INTERMISSION_BITS == CAN_INTERMISSION_BITS && SUSPEND_BITS == CAN_SUSPEND_BITS,
          "package: stuff width, EOF, intermission, suspend");
      env.check(
          FLAG_BITS == CAN_FLAG_BITS && DELIM_BITS == CAN_DELIM_BITS &&
                INTEGRATION_BITS == CAN_INTEGRATION_BITS && IDLE_RUN_BITS == CAN_IDLE_RUN_BITS &&
                DOMINANT_SEQUENCE == CAN_DOMINANT_SEQUENCE && DOMINANT_TOLERATED == 7,
          "package: flags, delimiters, integration, bus-off sequences");
      env.check(
          FLD_INTEGRATE == 0 && FLD_IDLE == 1 && FLD_SOF == 2 && FLD_ID_A == 3 &&
                FLD_SRR_RTR == 4 && FLD_IDE == 5 && FLD_ID_B == 6 && FLD_RTR == 7 && FLD_R1 == 8 &&
                FLD_R0 == 9 && FLD_DLC == 10 && FLD_DATA == 11 && FLD_CRC == 12 &&
                FLD_CRC_DELIM == 13 && FLD_ACK_SLOT == 14 && FLD_ACK_DELIM == 15 &&
                FLD_EOF == 16 && FLD_INTERMISSION == 17 && FLD_SUSPEND == 18 &&
                FLD_ERR_FLAG == 19 && FLD_ERR_WAIT == 20 && FLD_ERR_DELIM == 21 &&
                FLD_OVL_FLAG == 22 && FLD_OVL_WAIT == 23 && FLD_OVL_DELIM == 24 &&
                FLD_BUS_OFF == 25,
          "package: field codes of the specification");
      env.check($bits(frame_t) == 99 && CRC_W == 15 && RECESSIVE == 1'b1 && DOMINANT == 1'b0,
                "package: 99-bit frame record, 1 = recessive");
    endfunction

    // The specification's worked examples: bus bits and CRC of the frame helpers
    function void worked_examples();
      frame_t frame;
      bit_queue_t stuffed;
      string text;
      package_constants();
      frame = '0;
      frame.id[28:18] = 11'h123;
      frame.dlc = 2;
      frame.data[0] = 8'h11;
      frame.data[1] = 8'h22;
      expect_stream(frame, 15'h04B7, "0001001000110000011000010001001000100000110010110111");
      frame = '0;
      frame.dlc = 1;
      expect_stream(frame, 15'h4426, "0000010000010000010001000001000100010000100110");
      frame = '0;
      frame.id = 29'h1ABCDE01;
      frame.ide = 1;
      frame.rtr = 1;
      frame.dlc = 3;
      expect_stream(frame, 15'h56D8, "01101010111110100110111100000100011000011101011011011000");
      frame = '0;
      frame.id = 29'h0CF00400;
      frame.ide = 1;
      frame.dlc = 8;
      frame.data[0] = 8'hFF;
      frame.data[1] = 8'h7D;
      frame.data[2] = 8'h7D;
      frame.data[3] = 8'h00;
      frame.data[4] = 8'hFF;
      frame.data[5] = 8'hFF;
      frame.data[6] = 8'hFF;
      frame.data[7] = 8'hFF;
      expect_stream(frame, 15'h5BE3, {
                    "001100111100110000010010000010000010001000111110111011111001011111001000001",
                    "000111110111110111110111110111110111110111011011111000011"
                    });
    endfunction

    function void expect_stream(input frame_t frame, input logic [14:0] crc, input string bits);
      bit_queue_t stuffed;
      string text;
      stuffed = stuffed_frame(frame);
      text = "";
      foreach (stuffed[i]) text = {text, stuffed[i] ? "1" : "0"};
      env.check(crc15(frame_bits(frame)) == crc, $sformatf(
                "worked example %s: CRC %04x, specification %04x",
                frame_text(
                    frame
                ),
                crc15(
                    frame_bits(frame)
                ),
                crc
                ));
      env.check(text == bits, $sformatf("worked example %s: stuffed %s", frame_text(frame), text));
    endfunction

    // Three behavioural nodes next to the block under test
    function void add_nodes(input int count);
      for (int i = 0; i < count; i++) void'(env.add_node($sformatf("node%0d", i + 1)));
    endfunction

    task automatic start(input bit random_bits);
      if (random_bits) env.source.configure_random(8, 24, 25);
      else env.source.configure_fixed(16, 13);
      env.reset_dut(3);
      env.run_bits(14);
      env.check(env.dut_outputs().integrated, "block integrated after 11 recessive bits");
      env.check(env.dut_outputs().idle, "block idle after integration");
    endtask

    // Every receiver delivered every frame completed by another sender once, in bus order
    function void check_deliveries(input string what);
      frame_t expected[$];
      foreach (env.nodes[i]) begin
        if (env.nodes[i].counters.bus_off()) continue;
        expected.delete();
        foreach (env.completions[k]) begin
          if (env.completions[k].sender != env.nodes[i].name || env.nodes[i].self_rx ||
              env.nodes[i].loopback)
            expected.push_back(normalize(env.completions[k].frame));
        end
        compare_lists(expected, env.nodes[i].received, {what, " ", env.nodes[i].name});
      end
      expected.delete();
      foreach (env.completions[k]) begin
        if (env.completions[k].sender != "dut" || env.dut_self_rx || env.dut_loopback)
          expected.push_back(normalize(env.completions[k].frame));
      end
      compare_lists(expected, env.dut_received, {what, " dut"});
    endfunction

    function void compare_lists(input frame_t expected[$], input frame_t got[$], input string what);
      bit same;
      same = (expected.size() == got.size());
      for (int i = 0; same && i < expected.size(); i++) same = (expected[i] == got[i]);
      env.check(same, $sformatf(
                "%s: %0d frames delivered, %0d expected", what, got.size(), expected.size()));
      if (!same) begin
        for (int i = 0; i < expected.size() || i < got.size(); i++) begin
          if (i < 6)
            $display(
                "  %0d: got %s expected %s",
                i,
                (i < got.size()) ? frame_text(
                    got[i]
                ) : "-",
                (i < expected.size()) ? frame_text(
                    expected[i]
                ) : "-"
            );
        end
      end
    endfunction

    function bit unique_arbitration(input frame_t frame, input frame_t others[$]);
      foreach (others[i]) if (same_arbitration(frame, others[i])) return 0;
      return 1;
    endfunction

    // Random frames of all 64 formats (base/extended, data/remote, DLC 0..15), from random
    // senders, sometimes several at once so that they contend
    task automatic random_traffic(input int frames);
      frame_t batch[$];
      int sent;
      int combination;
      int senders;
      env.clear_logs();
      sent = 0;
      combination = $urandom_range(0, 63);
      while (sent < frames) begin
        batch.delete();
        senders = $urandom_range(1, 3);
        for (int s = 0; s < senders && sent < frames; s++) begin
          frame_t frame;
          int who;
          do
          frame = env.generator.format_frame(combination);
          while (!unique_arbitration(
              frame, batch
          ));
          batch.push_back(frame);
          combination = (combination + 1) % 64;
          sent++;
          who = $urandom_range(0, env.nodes.size());
          if (who == 0) env.host_queue.push_back(frame);
          else env.nodes[who-1].queue.push_back(frame);
        end
        env.run_bits($urandom_range(0, 60));
        // Senders never reuse an arbitration field that is still queued elsewhere
        env.run_until_quiet(4000, "random traffic batch");
      end
      env.run_until_quiet(4000, "random traffic");
      check_deliveries("random traffic");
      foreach (env.dut_statuses[i])
        env.check(env.dut_statuses[i] == TXS_SENT, $sformatf(
                  "random traffic: status %s", env.dut_statuses[i].name()));
      env.check(env.statuses_seen == env.host_accepted.size(),
                "random traffic: one status per request");
      env.check(env.completions.size() == frames, $sformatf(
                "random traffic: %0d of %0d frames completed", env.completions.size(), frames));
      env.check(env.overruns == 0, "random traffic: no overrun");
    endtask

    // Arbitration: identifiers sharing prefixes, base against extended, data against remote.
    // Every sender loads its frames during a kick frame, so that all start at the same SOF.
    task automatic arbitration_rounds(input int rounds, ref int wrong_winner, ref int lost_or_dup,
                                      ref int out_of_order);
      for (int r = 0; r < rounds; r++) begin
        frame_t pool[$];
        frame_t chosen[$];
        frame_t per_sender[4][$];
        frame_t kick;
        frame_t remaining[$];
        logic [10:0] base_id;
        logic [17:0] extension;
        int count;
        env.clear_logs();
        base_id   = 11'($urandom_range(1, 2046));
        extension = 18'($urandom());
        pool.push_back(shaped(0, 0, base_id, extension));
        pool.push_back(shaped(0, 1, base_id, extension));
        pool.push_back(shaped(1, 0, base_id, extension));
        pool.push_back(shaped(1, 1, base_id, extension));
        pool.push_back(shaped(1, 0, base_id, extension ^ 18'h1));
        pool.push_back(shaped(1, 1, base_id, extension ^ 18'h20000));
        pool.push_back(shaped(0, 0, base_id ^ 11'h1, extension));
        pool.push_back(shaped(0, 1, base_id ^ 11'(1 << $urandom_range(0, 10)), extension));
        pool.push_back(shaped(1, 0, base_id ^ 11'h1, extension));
        pool.shuffle();
        count = $urandom_range(4, 7);
        foreach (pool[i]) begin
          if (chosen.size() < count && unique_arbitration(pool[i], chosen))
            chosen.push_back(pool[i]);
        end
        // Up to two frames per sender, each sender's frames in priority order
        foreach (chosen[i]) begin
          int who;
          do who = $urandom_range(0, 3); while (per_sender[who].size() >= 2);
          per_sender[who].push_back(chosen[i]);
        end
        for (int w = 0; w < 4; w++) begin
          if (per_sender[w].size() == 2 && wins_against(per_sender[w][1], per_sender[w][0])) begin
            frame_t swap;
            swap = per_sender[w][0];
            per_sender[w][0] = per_sender[w][1];
            per_sender[w][1] = swap;
          end
        end
        do kick = env.generator.random_frame(); while (!unique_arbitration(kick, chosen));
        env.nodes[2].queue.push_back(kick);
        env.run_bits(4);
        foreach (per_sender[0][i]) env.host_queue.push_back(per_sender[0][i]);
        for (int w = 1; w < 4; w++)
        foreach (per_sender[w][i]) env.nodes[w-1].queue.push_back(per_sender[w][i]);
        env.run_until_quiet(6000, "arbitration round");
        // The kick is the first completion; every later one must beat all frames still queued
        remaining = chosen;
        for (int k = 1; k < env.completions.size(); k++) begin
          int found;
          found = -1;
          foreach (remaining[i]) if (remaining[i] == env.completions[k].frame) found = i;
          if (found < 0) begin
            lost_or_dup++;
            continue;
          end
          foreach (remaining[i]) begin
            if (i != found && wins_against(remaining[i], remaining[found])) begin
              wrong_winner++;
              out_of_order++;
              break;
            end
          end
          remaining.delete(found);
        end
        lost_or_dup += remaining.size();
        env.check(env.completions.size() == chosen.size() + 1, $sformatf(
                  "arbitration round %0d: %0d completions for %0d frames and the kick",
                  r,
                  env.completions.size(),
                  chosen.size()
                  ));
        check_deliveries($sformatf("arbitration round %0d", r));
        env.check(env.arb_losses > 0 || per_sender[0].size() == 0 || !lost_by_dut(
                  per_sender[0], chosen), "arbitration round: the block lost");
        if (env.arb_losses == 0 && lost_by_dut(per_sender[0], chosen)) begin
          foreach (per_sender[w])
          foreach (per_sender[w][i]) $display("  sender %0d: %s", w, frame_text(per_sender[w][i]));
          foreach (env.completions[k])
          $display(
              "  completed %s %s", env.completions[k].sender, frame_text(env.completions[k].frame)
          );
        end
      end
    endtask

    // 1 when a frame of another sender in the round beats one of the block's frames
    function bit lost_by_dut(input frame_t mine[$], input frame_t all[$]);
      foreach (mine[m]) begin
        foreach (all[a]) begin
          bit own;
          own = 0;
          foreach (mine[o]) if (mine[o] == all[a]) own = 1;
          if (!own && wins_against(all[a], mine[m])) return 1;
        end
      end
      return 0;
    endfunction

    function frame_t shaped(input bit extended, input bit remote, input logic [10:0] base_id,
                            input logic [17:0] extension);
      frame_t frame;
      frame = env.generator.make(extended, remote, $urandom_range(0, 8));
      frame.id = {base_id, extension};
      return frame;
    endfunction

    // One disturbance on one frame; the frame is then retried until it succeeds
    task automatic disturb(input string label, input bit dut_sends, input frame_t frame,
                           input injection disturbance, input int max_bits,
                           input injection follow_up = null);
      env.clear_logs();
      // Every case starts from cleared error counters; passive cases force the state
      env.dut_counters.clear();
      foreach (env.nodes[i]) env.nodes[i].counters.clear();
      env.injections.push_back(disturbance);
      if (follow_up != null) env.injections.push_back(follow_up);
      if (dut_sends) env.host_queue.push_back(frame);
      else env.nodes[0].queue.push_back(frame);
      env.run_until_quiet(max_bits, label);
      env.check(disturbance.fired, {label, ": disturbance applied"});
    endtask

    // Every error kind at every field: flips seen by every node, by the block only or by one
    // node only, at frame bits and stuff bits, with the block as transmitter and as receiver
    task automatic error_sweep(ref int cases_run);
      field_e fields[$];
      int indexes[$];
      frame_t formats[4];
      longint masks[3];
      string mask_names[3];
      masks[0] = ALL_VIEWS;
      masks[1] = DUT_VIEW;
      masks[2] = 64'h2;
      mask_names[0] = "all";
      mask_names[1] = "block";
      mask_names[2] = "node1";
      formats[0] = env.generator.make(0, 0, 2);
      formats[1] = env.generator.make(1, 0, 1);
      formats[2] = env.generator.make(1, 1, 5);
      formats[3] = env.generator.make(0, 1, 0);
      fields = '{
          FLD_SOF,
          FLD_ID_A,
          FLD_ID_A,
          FLD_ID_A,
          FLD_SRR_RTR,
          FLD_IDE,
          FLD_ID_B,
          FLD_ID_B,
          FLD_RTR,
          FLD_R1,
          FLD_R0,
          FLD_DLC,
          FLD_DLC,
          FLD_DATA,
          FLD_DATA,
          FLD_CRC,
          FLD_CRC,
          FLD_CRC_DELIM,
          FLD_ACK_SLOT,
          FLD_ACK_DELIM,
          FLD_EOF,
          FLD_EOF,
          FLD_EOF,
          FLD_EOF,
          FLD_EOF,
          FLD_EOF,
          FLD_EOF,
          FLD_INTERMISSION,
          FLD_INTERMISSION,
          FLD_INTERMISSION
      };
      indexes = '{
          0,
          0,
          5,
          10,
          0,
          0,
          0,
          17,
          0,
          0,
          0,
          0,
          3,
          0,
          7,
          0,
          14,
          0,
          0,
          0,
          0,
          1,
          2,
          3,
          4,
          5,
          6,
          0,
          1,
          2
      };
      for (int role = 0; role < 2; role++) begin
        foreach (formats[f]) begin
          foreach (fields[k]) begin
            for (int m = 0; m < 3; m++) begin
              injection disturbance;
              string label;
              if (!field_in_format(fields[k], formats[f])) continue;
              if (fields[k] == FLD_DATA && indexes[k] >= 8 * data_bytes(formats[f])) continue;
              label = $sformatf(
                  "%s %s, %s.%0d flipped for %s",
                  role ? "receive" : "transmit",
                  frame_text(
                      formats[f]
                  ),
                  fields[k].name(),
                  indexes[k],
                  mask_names[m]
              );
              disturbance = new(label, 0, fields[k], indexes[k], 0, masks[m], INJ_FLIP, 1);
              if (fields[k] == FLD_SOF)
                disturbance.trigger_engine = role ? env.nodes[0].engine : env.reference.engine;
              disturb(label, role == 0, formats[f], disturbance, 3000);
              expect_first_error(label, role == 0, fields[k], indexes[k], m);
              cases_run++;
            end
          end
        end
      end
      // Stuff bits: frames with long equal runs, each stuff bit flipped in turn
      for (int role = 0; role < 2; role++) begin
        frame_t frame;
        bit_queue_t bits;
        frame = '0;
        frame.ide = role[0];
        frame.id = role ? 29'h0000_0000 : 29'h1FFF_FFFF;
        frame.dlc = 2;
        frame.data[0] = 8'h00;
        frame.data[1] = 8'hFF;
        for (int m = 0; m < 3; m++) begin
          for (
              int skip = 0;
              skip < stuffed_frame(frame).size() - frame_bits_with_crc(frame).size();
              skip++
          ) begin
            injection disturbance;
            string label;
            label = $sformatf(
                "%s stuff bit %0d of %s flipped for %s",
                role ? "receive" : "transmit",
                skip,
                frame_text(
                    frame
                ),
                mask_names[m]
            );
            disturbance = new(label, 0, FLD_SOF, 0, 1, masks[m], INJ_FLIP, 1);
            disturbance.field = FLD_INTEGRATE;
            disturbance.skip = skip;
            disturb_stuff(label, role == 0, frame, disturbance);
            // A flipped stuff bit equals the bit before it: the receiver's stuff error; the
            // transmitter sees its own bit overwritten
            if (m == 1 && role == 1) expect_kind(label, ERR_STUFF, 0, FC_RX_ERROR);
            if (m != 2 && role == 0) begin
              // Only in front of an identifier, SRR or RTR bit: a base IDE follows RTR
              if (env.first_error.err_kind == ERR_STUFF)
                env.check(
                    env.first_error.err_field inside {FLD_ID_A, FLD_SRR_RTR, FLD_ID_B, FLD_RTR}, {
                    label, ": stuff error of the transmitter only before identifier, SRR or RTR"});
              else expect_kind(label, ERR_BIT, 1, FC_TX_ERROR);
            end
            cases_run++;
          end
        end
      end
      // The arbitration stuff exemption ends at RTR: base data frame 0x010, DLC 1, sent by the
      // block single-shot. SOF and ID-28 .. ID-25 are five dominant bits, and so are ID-21 ..
      // ID-18 and RTR: a recessive stuff bit follows each. Monitored dominant, the one in front
      // of ID-24 is the stuff error during arbitration with no event; the one in front of IDE
      // lies after RTR, so the bit error wins with a transmit-error event. Either way the
      // single-shot request ends with its error status.
      begin
        frame_t frame;
        frame = env.generator.make(0, 0, 1);
        frame.id[ID_W-1-:BASE_ID_W] = 11'h010;
        env.dut_single_shot = 1;
        for (int which = 0; which < 2; which++) begin
          for (int m = 0; m < 2; m++) begin
            injection disturbance;
            string label;
            string frame_name;
            string next_bit_name;
            field_e at_field;
            int at_index;
            at_field = which ? FLD_IDE : FLD_ID_A;
            at_index = which ? 0 : 4;
            next_bit_name = which ? "IDE" : "ID-24";
            frame_name = frame_text(frame);
            label = $sformatf(
                "transmit single-shot %s, recessive stuff bit in front of %s dominant for %s",
                frame_name,
                next_bit_name,
                mask_names[m]
            );
            disturbance = new(label, 0, at_field, at_index, 1, masks[m], INJ_DOMINANT, 1);
            disturb(label, 1, frame, disturbance, 3000);
            if (which) begin
              expect_at(label, ERR_BIT, 1, FLD_IDE, 0, FC_TX_ERROR);
              env.check(env.dut_events.size() == 1 && env.dut_events[0] == FC_TX_ERROR, $sformatf(
                        "%s: %0d events, expected FC_TX_ERROR alone", label, env.dut_events.size()
                        ));
            end else begin
              expect_at(label, ERR_STUFF, 1, FLD_ID_A, 4, FC_NONE);
              env.check(env.dut_events.size() == 0, $sformatf(
                        "%s: %0d events, expected none", label, env.dut_events.size()));
            end
            env.check(env.dut_statuses.size() == 1 && env.dut_statuses[0] == TXS_ERROR, {
                      label, ": one status, TXS_ERROR"});
            cases_run++;
          end
        end
        env.dut_single_shot = 0;
      end
    endtask

    // A stuff-bit disturbance triggers on the observer's n-th stuff bit in any field
    task automatic disturb_stuff(input string label, input bit dut_sends, input frame_t frame,
                                 input injection disturbance);
      disturbance.field = FLD_INTEGRATE;
      disturbance.on_stuff = 1;
      disturbance.index = -1;
      disturb(label, dut_sends, frame, disturbance, 3000);
    endtask

    function bit field_in_format(input field_e field, input frame_t frame);
      if (field inside {FLD_ID_B, FLD_RTR, FLD_R1}) return frame.ide;
      if (field == FLD_DATA) return data_bytes(frame) > 0;
      return 1;
    endfunction

    // Disturbances inside error and overload frames, triggered on the block's own position:
    // bit errors in its active flags, dominant bits in the wait (first-bit rule and the +8
    // sequences), dominant delimiter bits, overload conditions after EOF, intermission and
    // delimiters, and flags superposed from nodes that detect the error later
    task automatic flag_scenarios(ref int cases_run, ref int longest_dominant);
      frame_t frame;
      injection first;
      injection second;
      int wait_lengths[$];
      int overload_wait_lengths[$];
      string label;
      wait_lengths = '{1, 2, 7, 8, 9, 15, 16, 17, 24};
      overload_wait_lengths = '{1, 8, 9, 16};
      // Each case starts with a data bit that only the block sees flipped (it is receiver), or
      // one that every node sees (it is transmitter)
      for (int role = 0; role < 2; role++) begin
        for (int passive = 0; passive < 2; passive++) begin
          env.dut_force_passive = passive[0];
          for (int k = 0; k < CAN_FLAG_BITS; k++) begin
            frame = env.generator.make(role[0], 0, 4);
            label = $sformatf(
                "%s %s flag bit %0d overwritten",
                role ? "receive" : "transmit",
                passive ? "passive" : "active",
                k
            );
            first = new(label, 0, FLD_DATA, 9, 0, role ? DUT_VIEW : ALL_VIEWS, INJ_FLIP, 1);
            second = new(label, 1, FLD_ERR_FLAG, k, -1, DUT_VIEW, INJ_FLIP, 1);
            disturb(label, role == 0, frame, first, 4000, second);
            env.check(second.fired, {label, ": second disturbance applied"});
            cases_run++;
          end
          foreach (wait_lengths[n]) begin
            int dominant_bits;
            dominant_bits = wait_lengths[n];
            frame = env.generator.make(role[0], 0, 3);
            label = $sformatf(
                "%s %s flag, %0d dominant bits after it",
                role ? "receive" : "transmit",
                passive ? "passive" : "active",
                dominant_bits
            );
            first = new(label, 0, FLD_DATA, 5, 0, role ? DUT_VIEW : ALL_VIEWS, INJ_FLIP, 1);
            second = new(label, 1, FLD_ERR_WAIT, 0, -1, ALL_VIEWS, INJ_DOMINANT, dominant_bits);
            disturb(label, role == 0, frame, first, 5000, second);
            env.check(second.fired, {label, ": dominant bits applied"});
            cases_run++;
          end
          for (int k = 0; k < CAN_DELIM_BITS - 1; k++) begin
            frame = env.generator.make(role[0], 0, 1);
            label = $sformatf(
                "%s %s flag, error delimiter bit %0d dominant",
                role ? "receive" : "transmit",
                passive ? "passive" : "active",
                k + 2
            );
            first = new(label, 0, FLD_DATA, 3, 0, role ? DUT_VIEW : ALL_VIEWS, INJ_FLIP, 1);
            second = new(label, 1, FLD_ERR_DELIM, k, -1, ALL_VIEWS, INJ_DOMINANT, 1);
            disturb(label, role == 0, frame, first, 5000, second);
            env.check(second.fired, {label, ": delimiter disturbance applied"});
            cases_run++;
          end
        end
        env.dut_force_passive = 0;
        // Overload frames: dominant intermission bits 1 and 2, a receiver's last EOF bit, then
        // disturbances inside the overload frame
        for (int k = 0; k < 3; k++) begin
          frame = env.generator.make(role[0], 1, 2);
          label = $sformatf("%s: overload condition %0d", role ? "receive" : "transmit", k);
          if (k < 2) first = new(label, 0, FLD_INTERMISSION, k, -1, ALL_VIEWS, INJ_FLIP, 1);
          else first = new(label, 0, FLD_EOF, 6, -1, DUT_VIEW, INJ_FLIP, 1);
          disturb(label, role == 0, frame, first, 3000);
          cases_run++;
        end
        for (int k = 0; k < CAN_FLAG_BITS; k++) begin
          frame = env.generator.make(role[0], 0, 2);
          label =
              $sformatf("%s: overload flag bit %0d overwritten", role ? "receive" : "transmit", k);
          first = new(label, 0, FLD_INTERMISSION, 0, -1, ALL_VIEWS, INJ_FLIP, 1);
          second = new(label, 1, FLD_OVL_FLAG, k, -1, DUT_VIEW, INJ_FLIP, 1);
          disturb(label, role == 0, frame, first, 4000, second);
          cases_run++;
        end
        foreach (overload_wait_lengths[n]) begin
          int dominant_bits;
          dominant_bits = overload_wait_lengths[n];
          frame = env.generator.make(role[0], 0, 2);
          label = $sformatf(
              "%s: %0d dominant bits after an overload flag",
              role ? "receive" : "transmit",
              dominant_bits
          );
          first = new(label, 0, FLD_INTERMISSION, 1, -1, ALL_VIEWS, INJ_FLIP, 1);
          second = new(label, 1, FLD_OVL_WAIT, 0, -1, ALL_VIEWS, INJ_DOMINANT, dominant_bits);
          disturb(label, role == 0, frame, first, 4000, second);
          cases_run++;
        end
        for (int k = 0; k < CAN_DELIM_BITS - 1; k++) begin
          frame = env.generator.make(role[0], 0, 2);
          label = $sformatf("%s: overload delimiter bit %0d dominant",
                            role ? "receive" : "transmit", k + 2);
          first = new(label, 0, FLD_INTERMISSION, 0, -1, ALL_VIEWS, INJ_FLIP, 1);
          second = new(label, 1, FLD_OVL_DELIM, k, -1, ALL_VIEWS, INJ_DOMINANT, 1);
          disturb(label, role == 0, frame, first, 4000, second);
          cases_run++;
        end
      end
      // Superposition: one node alone sees a flipped bit; the others find a stuff or form error
      // up to six bits later. The longest dominant run after the first flag bit is measured.
      for (int k = 0; k < 40; k++) begin
        int start_bit;
        frame = env.generator.make(k[0], 0, 8);
        label = $sformatf("superposition: node1 alone sees data bit %0d flipped", k);
        first = new(label, 0, FLD_DATA, k, 0, 64'h2, INJ_FLIP, 1);
        start_bit = int'(env.bit_count);
        disturb(label, k[1], frame, first, 3000);
        longest_dominant = max_int(longest_dominant, longest_run(start_bit));
        cases_run++;
      end
    endtask

    function int max_int(input int a, input int b);
      return (a > b) ? a : b;
    endfunction

    // Longest run of dominant bus bits from a bit on
    function int longest_run(input int from_bit);
      int run;
      int best;
      run  = 0;
      best = 0;
      for (int b = from_bit; b < env.bus_trace.size(); b++) begin
        run  = (env.bus_trace[b] == DOMINANT) ? run + 1 : 0;
        best = max_int(best, run);
      end
      return best;
    endfunction

    // Error-passive ACK error of the transmitter: with no dominant bit in its passive flag no
    // event; with another node's flag inside it one event at its first dominant bit
    task automatic passive_ack(ref int cases_run);
      frame_t   frame;
      injection first;
      injection second;
      env.dut_force_passive = 1;
      env.dut_single_shot = 1;
      frame = env.generator.make(0, 0, 1);
      first = new("passive ACK error", 0, FLD_ACK_SLOT, 0, -1, DUT_VIEW, INJ_FLIP, 1);
      disturb("passive ACK error, quiet flag", 1, frame, first, 2000);
      env.check(env.dut_statuses.size() == 1 && env.dut_statuses[0] == TXS_ERROR,
                "passive ACK error, single-shot: status error");
      cases_run++;
      frame  = env.generator.make(1, 0, 2);
      first  = new("passive ACK error", 0, FLD_ACK_SLOT, 0, -1, DUT_VIEW, INJ_FLIP, 1);
      second = new("passive ACK error", 0, FLD_EOF, 1, -1, 64'h2, INJ_FLIP, 1);
      disturb("passive ACK error, flag of another node inside", 1, frame, first, 2000, second);
      cases_run++;
      env.dut_force_passive = 0;
      env.dut_single_shot   = 0;
    endtask

    // Back-to-back: queued frames leave with exactly three intermission bits; received
    // back-to-back frames reach a host that takes each one just under a frame time later
    task automatic back_to_back(input int frames, ref int gaps_measured, ref int gap_errors,
                                ref int delivered, ref int expected_deliveries);
      int shortest_frame_clocks;
      env.clear_logs();
      env.gap_measure = 1;
      env.eof_pending = 0;
      env.gaps.delete();
      env.gap_errors = 0;
      for (int i = 0; i < frames; i++) env.host_queue.push_back(env.generator.random_frame());
      env.run_until_quiet(frames * 200, "back-to-back transmit");
      gaps_measured += env.gaps.size();
      gap_errors += env.gap_errors + (frames - 1 - env.gaps.size());
      env.check(env.gaps.size() == frames - 1 && env.gap_errors == 0, $sformatf(
                "back-to-back: %0d gaps measured, %0d not three recessive bits",
                env.gaps.size(),
                env.gap_errors
                ));
      env.gap_measure = 0;
      // The shortest frame (base, DLC 0, no stuff bit) is 44 bits from SOF to the last EOF bit
      env.clear_logs();
      shortest_frame_clocks = 44 * env.source.min_bit_clocks();
      env.rx_policy = RX_DELAYED;
      env.rx_delay_clocks = shortest_frame_clocks - 2;
      for (int i = 0; i < frames; i++) env.nodes[0].queue.push_back(env.generator.random_frame());
      env.run_until_quiet(frames * 200, "back-to-back receive");
      env.run_clocks(shortest_frame_clocks);
      delivered += env.dut_received.size();
      expected_deliveries += frames;
      env.check(env.dut_received.size() == frames && env.overruns == 0, $sformatf(
                "back-to-back receive: %0d of %0d delivered, %0d overruns",
                env.dut_received.size(),
                frames,
                env.overruns
                ));
      check_deliveries("back-to-back receive");
      env.rx_policy = RX_ALWAYS;
    endtask

    // Error-passive former transmitter: eight suspend bits after intermission; a frame of
    // another node started in that time is received first
    task automatic suspend(ref int cases_run);
      frame_t first;
      frame_t second;
      frame_t other;
      env.clear_logs();
      env.dut_force_passive = 1;
      env.gap_measure = 1;
      env.eof_pending = 0;
      env.gaps.delete();
      env.gap_errors = 0;
      env.expected_gap = CAN_INTERMISSION_BITS + CAN_SUSPEND_BITS;
      first = env.generator.make(0, 0, 1);
      second = env.generator.make(0, 0, 1);
      first.id[28:18] = 11'h100;
      second.id[28:18] = 11'h101;
      env.host_queue.push_back(first);
      env.host_queue.push_back(second);
      env.run_until_quiet(1000, "suspend, block alone");
      env.check(env.completions.size() == 2, "suspend: both frames sent");
      env.check(env.gaps.size() == 1 && env.gap_errors == 0,
                "suspend: eleven recessive bits between the frames");
      env.gap_measure  = 0;
      env.expected_gap = CAN_INTERMISSION_BITS;
      cases_run++;
      env.clear_logs();
      other = env.generator.make(1, 0, 2);
      other.id[28:18] = 11'h7F0;
      env.host_queue.push_back(first);
      env.host_queue.push_back(second);
      env.run_bits(30);
      env.nodes[1].queue.push_back(other);
      env.run_until_quiet(2000, "suspend, another node");
      env.check(env.completions.size() == 3 && env.completions[1].sender == "node2",
                "suspend: the other node's lower-priority frame goes first");
      cases_run++;
      env.dut_force_passive = 0;
    endtask

    // Bus-off: silence, an event per eleven recessive bits, requests kept; then recovery
    task automatic bus_off(ref int cases_run, ref int idle_events);
      frame_t mine;
      int events_before;
      env.clear_logs();
      env.dut_force_bus_off = 1;
      mine = env.generator.make(0, 0, 3);
      env.host_queue.push_back(mine);
      env.run_bits(30);
      for (int i = 0; i < 4; i++) env.nodes[i%3].queue.push_back(env.generator.random_frame());
      env.run_bits(700);
      foreach (env.dut_events[i]) begin
        if (env.dut_events[i] == FC_IDLE_11) idle_events++;
        else env.check(0, $sformatf("bus-off: event %s", env.dut_events[i].name()));
      end
      env.check(env.dut_received.size() == 0, "bus-off: nothing delivered");
      env.check(env.statuses_seen == 0, "bus-off: request kept");
      env.check(env.dut_events.size() > 0, "bus-off: 11-bit events");
      env.dut_force_bus_off = 0;
      env.run_until_quiet(3000, "bus-off recovery");
      env.check(env.statuses_seen == 1 && env.dut_statuses[0] == TXS_SENT,
                "bus-off: request sent after recovery");
      cases_run++;
      // Bus-off from the counters: every attempt is overwritten until TEC passes 255, then
      // 128 sequences of eleven recessive bits bring the node back
      env.clear_logs();
      env.dut_counters.clear();
      env.bus_off_seen = 0;
      mine = env.generator.make(0, 0, 2);
      env.host_queue.push_back(mine);
      for (int attempt = 0; attempt < 40; attempt++) begin
        injection disturbance;
        disturbance = new("bus-off by counters", 1, FLD_DATA, 2, 0, ALL_VIEWS, INJ_FLIP, 1);
        disturbance.skip = attempt;
        env.injections.push_back(disturbance);
      end
      env.run_bits(5000);
      env.check(env.bus_off_seen, "bus-off by counters: reached");
      env.injections.delete();
      env.run_until_quiet(20000, "bus-off by counters, recovery");
      env.check(env.statuses_seen == 1 && env.dut_statuses[0] == TXS_SENT,
                "bus-off by counters: request sent after recovery");
      env.dut_counters.clear();
      cases_run++;
    endtask

    // Listen-only, loopback and self-reception
    task automatic modes(ref int cases_run);
      frame_t mine;
      env.clear_logs();
      env.wait_idle();
      env.dut_listen_only = 1;
      env.run_bits(12);
      for (int i = 0; i < 3; i++) env.nodes[i].queue.push_back(env.generator.random_frame());
      env.run_until_quiet(1500, "listen-only");
      env.check(env.dut_received.size() == 3, "listen-only: frames delivered");
      check_deliveries("listen-only");
      // A local error runs a passive flag internally; the request stays queued meanwhile
      mine = env.generator.make(1, 0, 8);
      env.host_queue.push_back(mine);
      begin
        injection disturbance;
        disturbance = new("listen-only, local error", 0, FLD_DATA, 1, 0, DUT_VIEW, INJ_FLIP, 1);
        env.injections.push_back(disturbance);
      end
      env.nodes[1].queue.push_back(env.generator.make(0, 0, 4));
      env.run_bits(400);
      env.check(env.dut_events.size() == 0, "listen-only: no events");
      env.check(env.statuses_seen == 0, "listen-only: request kept");
      env.check(env.dut_errors_seen > 0, "listen-only: local error detected");
      env.wait_idle();
      env.dut_listen_only = 0;
      env.run_until_quiet(2000, "listen-only, then normal");
      env.check(env.statuses_seen == 1, "listen-only: request sent after the mode ends");
      cases_run++;
      // Loopback with nobody to acknowledge: the frame is accepted and delivered to itself
      env.clear_logs();
      foreach (env.nodes[i]) env.nodes[i].listen_only = 1;
      env.wait_idle();
      env.dut_loopback = 1;
      env.run_bits(12);
      for (int i = 0; i < 3; i++) env.host_queue.push_back(env.generator.random_frame());
      env.run_until_quiet(1000, "loopback");
      env.check(env.statuses_seen == 3 && env.dut_received.size() == 3,
                "loopback: three sent and delivered to itself");
      check_deliveries("loopback");
      foreach (env.nodes[i]) env.nodes[i].listen_only = 0;
      env.wait_idle();
      env.dut_loopback = 0;
      env.run_bits(12);
      cases_run++;
      // Self-reception
      env.clear_logs();
      env.wait_idle();
      env.dut_self_rx = 1;
      env.run_bits(12);
      for (int i = 0; i < 3; i++) env.host_queue.push_back(env.generator.random_frame());
      env.nodes[0].queue.push_back(env.generator.random_frame());
      env.run_until_quiet(1500, "self-reception");
      check_deliveries("self-reception");
      env.wait_idle();
      env.dut_self_rx = 0;
      env.run_bits(12);
      cases_run++;
    endtask

    // A full receive register: later frames are dropped with an overrun, the held one kept
    task automatic overrun(ref int cases_run);
      frame_t first;
      env.clear_logs();
      env.rx_policy = RX_NEVER;
      first = env.generator.make(0, 0, 1);
      env.nodes[0].queue.push_back(first);
      env.run_until_quiet(1500, "overrun, first frame");
      for (int i = 0; i < 2; i++) env.nodes[1].queue.push_back(env.generator.random_frame());
      env.run_until_quiet(1500, "overrun");
      env.check(env.overruns == 2, $sformatf("overrun: %0d overruns, 2 expected", env.overruns));
      env.rx_policy = RX_ALWAYS;
      env.run_clocks(4);
      env.check(env.dut_received.size() == 1 && env.dut_received[0] == normalize(first),
                "overrun: the first frame kept");
      cases_run++;
    endtask

    // Abort in every phase and single-shot
    task automatic abort_and_single_shot(ref int cases_run);
      frame_t a;
      frame_t b;
      frame_t winner;
      // Both requests held while another node's frame is on the bus: both aborted
      env.clear_logs();
      env.nodes[0].queue.push_back(env.generator.random_frame());
      env.run_bits(5);
      env.host_queue.push_back(env.generator.random_frame());
      env.host_queue.push_back(env.generator.random_frame());
      env.run_bits(20);
      env.abort_request = 1;
      env.run_until_quiet(1000, "abort while waiting");
      env.check(
          env.dut_statuses.size() == 2 && env.dut_statuses[0] == TXS_ABORTED &&
                env.dut_statuses[1] == TXS_ABORTED,
          "abort while waiting: both aborted");
      cases_run++;
      // Abort while the first is on the bus: it is sent, the held one aborted
      env.clear_logs();
      env.host_queue.push_back(env.generator.random_frame());
      env.host_queue.push_back(env.generator.random_frame());
      env.run_bits(20);
      env.abort_request = 1;
      env.run_until_quiet(1000, "abort on the bus");
      env.check(
          env.dut_statuses.size() == 2 && env.dut_statuses[0] == TXS_SENT &&
                env.dut_statuses[1] == TXS_ABORTED,
          "abort on the bus: sent, then aborted");
      cases_run++;
      // Abort of an attempt that then loses arbitration
      env.clear_logs();
      a = env.generator.make(0, 0, 1);
      winner = env.generator.make(0, 0, 1);
      a.id[28:18] = 11'h401;
      winner.id[28:18] = 11'h400;
      env.nodes[2].queue.push_back(env.generator.make(0, 0, 0));
      env.run_bits(3);
      env.host_queue.push_back(a);
      env.nodes[0].queue.push_back(winner);
      env.run_until_on_bus(FLD_ID_A, 200);
      env.abort_request = 1;
      env.run_until_quiet(1500, "abort, then arbitration lost");
      env.check(env.dut_statuses.size() == 1 && env.dut_statuses[0] == TXS_ABORTED,
                "abort, then arbitration lost: aborted");
      cases_run++;
      // Single-shot: lost arbitration and an error end the request
      env.clear_logs();
      env.dut_single_shot = 1;
      env.nodes[2].queue.push_back(env.generator.make(0, 0, 0));
      env.run_bits(3);
      env.host_queue.push_back(a);
      env.nodes[0].queue.push_back(winner);
      env.run_until_quiet(1500, "single-shot, lost");
      env.check(env.dut_statuses.size() == 1 && env.dut_statuses[0] == TXS_LOST,
                "single-shot: lost");
      cases_run++;
      env.clear_logs();
      b = env.generator.make(1, 0, 4);
      begin
        injection disturbance;
        disturbance = new("single-shot error", 0, FLD_DATA, 4, 0, ALL_VIEWS, INJ_FLIP, 1);
        disturb("single-shot, error", 1, b, disturbance, 1500);
      end
      env.check(env.dut_statuses.size() == 1 && env.dut_statuses[0] == TXS_ERROR,
                "single-shot: error");
      env.dut_single_shot = 0;
      cases_run++;
    endtask

    // Reset of the block in the middle of its own frame and of a received one; the bus goes on
    task automatic reset_in_operation(ref int cases_run);
      env.clear_logs();
      env.host_queue.push_back(env.generator.make(1, 0, 8));
      env.run_bits(40);
      env.reset_dut(2);
      env.clear_logs();
      env.dut_counters.clear();
      env.run_until_quiet(2000, "reset while transmitting");
      env.check(env.dut_outputs().integrated, "reset while transmitting: integrated again");
      cases_run++;
      env.nodes[1].queue.push_back(env.generator.make(0, 0, 8));
      env.run_bits(50);
      env.reset_dut(5);
      env.dut_counters.clear();
      env.run_until_quiet(2000, "reset while receiving");
      env.clear_logs();
      env.nodes[1].queue.push_back(env.generator.make(0, 0, 8));
      env.host_queue.push_back(env.generator.make(1, 1, 2));
      env.run_until_quiet(2000, "traffic after reset");
      check_deliveries("traffic after reset");
      cases_run++;
    endtask

    // The first error of the block in a sweep case, where ISO 11898-1 names it without doubt
    function void expect_first_error(input string label, input bit dut_sends, input field_e field,
                                     input int index, input int view);
      bit dut_sees;
      dut_sees = (view != 2);
      if (!dut_sees && !dut_sends) return;
      if (dut_sends && dut_sees) begin
        // The transmitter's own bit overwritten: a bit error there, except arbitration bits sent
        // recessive (a loss) and the ACK slot (its error is the missing ACK)
        if (field == FLD_ACK_SLOT) expect_at(label, ERR_NONE, 1, field, index, FC_NONE);
        else if (field == FLD_INTERMISSION) expect_at(label, ERR_NONE, 1, field, index, FC_NONE);
        else if (!(field inside {FLD_ID_A, FLD_SRR_RTR, FLD_IDE, FLD_ID_B, FLD_RTR}))
          expect_at(label, ERR_BIT, 1, field, index, FC_TX_ERROR);
      end else if (dut_sends && view == 2) begin
        // node1 alone sees it: the block finds node1's flag later, never before the disturbance
        if (env.dut_errors_seen > 0)
          env.check(
              env.first_error.err_field >= field || env.first_error.err_field >= FLD_ERR_FLAG
                    || field == FLD_INTERMISSION,
              {label, ": error not before the disturbance"});
      end else if (view == 1) begin
        // The block alone as receiver
        if (field inside {FLD_CRC_DELIM, FLD_ACK_DELIM} ||
            (field == FLD_EOF && index < CAN_EOF_BITS - 1))
          expect_at(label, ERR_FORM, 0, field, index, FC_RX_ERROR);
        if (field == FLD_DATA || field == FLD_CRC) begin
          // A flip that hides or fakes a stuff condition shifts the fields by a bit: then a
          // form error at a delimiter comes first
          env.check(
              env.dut_errors_seen > 0 &&
                    env.first_error.err_kind inside {ERR_STUFF, ERR_CRC, ERR_FORM},
              $sformatf(
              "%s: stuff, CRC or form error, got %s", label, env.first_error.err_kind.name()));
          if (env.first_error.err_kind == ERR_CRC)
            env.check(env.first_error.err_field == FLD_ACK_DELIM, {
                      label, ": CRC error at ACK delimiter"});
        end
        if (field == FLD_EOF && index == CAN_EOF_BITS - 1) begin
          env.check(env.dut_errors_seen == 0, {label, ": last EOF bit is an overload condition"});
          env.check(env.dut_received.size() == 1, {label, ": frame delivered before it"});
        end
      end
    endfunction

    function void expect_at(input string label, input err_kind_e kind, input bit tx,
                            input field_e field, input int index, input fc_kind_e event_kind);
      if (kind == ERR_NONE) begin
        if (field == FLD_ACK_SLOT)
          expect_kind(label, ERR_ACK, 1, env.dut_force_passive ? FC_NONE : FC_TX_ERROR);
        return;
      end
      env.check(
          env.dut_errors_seen > 0 && env.first_error.err_kind == kind &&
                env.first_error.err_tx == tx && env.first_error.err_field == field &&
                env.first_error.err_index == index,
          $sformatf(
          "%s: first error %s tx %b at %s.%0d, expected %s tx %b at %s.%0d",
          label,
          env.first_error.err_kind.name(),
          env.first_error.err_tx,
          env.first_error.err_field.name(),
          env.first_error.err_index,
          kind.name(),
          tx,
          field.name(),
          index
          ));
      if (event_kind != FC_NONE) expect_event(label, event_kind);
    endfunction

    // The event of the error is among the block's events (a receiver's ACK event may come first)
    function void expect_event(input string label, input fc_kind_e event_kind);
      bit found;
      found = 0;
      foreach (env.dut_events[i]) if (env.dut_events[i] == event_kind) found = 1;
      env.check(found, $sformatf("%s: no %s event", label, event_kind.name()));
    endfunction

    function void expect_kind(input string label, input err_kind_e kind, input bit tx,
                              input fc_kind_e event_kind);
      env.check(
          env.dut_errors_seen > 0 && env.first_error.err_kind == kind &&
                env.first_error.err_tx == tx,
          $sformatf(
          "%s: first error %s tx %b, expected %s tx %b",
          label,
          env.first_error.err_kind.name(),
          env.first_error.err_tx,
          kind.name(),
          tx
          ));
      if (event_kind != FC_NONE) expect_event(label, event_kind);
    endfunction

    // A bus held dominant: in idle it is an SOF, the sixth dominant bit a stuff error, then the
    // wait after the flag counts each further sequence of eight dominant bits
    task automatic stuck_dominant(ref int cases_run);
      env.clear_logs();
      env.dut_counters.clear();
      foreach (env.nodes[i]) env.nodes[i].counters.clear();
      env.stuck_dominant = 1;
      env.run_bits(60);
      env.stuck_dominant = 0;
      env.run_until_quiet(1000, "stuck dominant");
      env.check(env.dut_errors_seen > 0 && env.first_error.err_kind == ERR_STUFF,
                "stuck dominant: a stuff error first");
      expect_event("stuck dominant", FC_RX_ERROR_8);
      env.nodes[0].queue.push_back(env.generator.random_frame());
      env.host_queue.push_back(env.generator.random_frame());
      env.run_until_quiet(1000, "traffic after stuck dominant");
      check_deliveries("traffic after stuck dominant");
      cases_run++;
    endtask

    // Random disturbances on random traffic: random field and bit, stuff or frame bit, random
    // set of nodes that see it, flips and dominant bursts; the error counters of every node run
    // free, so error-passive flags, suspend and bus-off come up on their own
    task automatic random_errors(input int count, ref int cases_run);
      field_e fields[$];
      int widths[$];
      fields = '{
          FLD_ID_A,
          FLD_SRR_RTR,
          FLD_IDE,
          FLD_ID_B,
          FLD_RTR,
          FLD_R1,
          FLD_R0,
          FLD_DLC,
          FLD_DATA,
          FLD_CRC,
          FLD_CRC_DELIM,
          FLD_ACK_SLOT,
          FLD_ACK_DELIM,
          FLD_EOF,
          FLD_INTERMISSION
      };
      widths = '{11, 1, 1, 18, 1, 1, 1, 4, 16, 15, 1, 1, 1, 7, 3};
      env.dut_counters.clear();
      foreach (env.nodes[i]) env.nodes[i].counters.clear();
      for (int i = 0; i < count; i++) begin
        injection disturbance;
        frame_t frame;
        int pick;
        int index;
        int who;
        int other;
        longint mask;
        string label;
        env.clear_logs();
        frame = env.generator.random_frame();
        pick  = $urandom_range(0, fields.size() - 1);
        case ($urandom_range(
            0, 4
        ))
          0: mask = ALL_VIEWS;
          1: mask = DUT_VIEW;
          2: mask = 64'h2;
          3: mask = 64'h4;
          default: mask = 64'($urandom_range(1, 15));
        endcase
        index = $urandom_range(0, widths[pick] - 1);
        label = $sformatf("random disturbance %0d at %s.%0d", i, fields[pick].name(), index);
        disturbance = new(label, 0, fields[pick], index, 0, mask, INJ_FLIP, 1);
        if ($urandom_range(0, 5) == 0) begin
          disturbance.index = -1;
          disturbance.on_stuff = 1;
          disturbance.skip = $urandom_range(0, 2);
        end
        if ($urandom_range(0, 7) == 0) begin
          disturbance.action = INJ_DOMINANT;
          disturbance.bits   = $urandom_range(1, 20);
        end
        env.injections.push_back(disturbance);
        who = $urandom_range(0, env.nodes.size());
        if (who == 0) env.host_queue.push_back(frame);
        else env.nodes[who-1].queue.push_back(frame);
        other = $urandom_range(0, env.nodes.size() - 1);
        if ($urandom_range(0, 2) == 0)
          env.nodes[other].queue.push_back(env.generator.random_frame());
        env.run_until_quiet(8000, label);
        cases_run++;
      end
    endtask

    // Aborts at random clocks while the block queues, sends, loses and retries frames among
    // contending nodes, with single-shot on or off; statuses stay one per request, in order
    task automatic random_aborts(input int rounds, ref int cases_run);
      for (int r = 0; r < rounds; r++) begin
        int requests;
        env.clear_logs();
        env.dut_single_shot = $urandom_range(0, 3) == 0;
        requests = $urandom_range(1, 4);
        for (int i = 0; i < requests; i++) env.host_queue.push_back(env.generator.random_frame());
        for (int i = 0; i < 3; i++)
        if ($urandom_range(0, 1)) env.nodes[i].queue.push_back(env.generator.random_frame());
        repeat ($urandom_range(
            1, 3
        )) begin
          env.run_clocks($urandom_range(1, 3000));
          env.abort_request = 1;
        end
        env.run_until_quiet(4000, "random aborts");
        env.check(env.statuses_seen == requests, $sformatf(
                  "random aborts: %0d statuses for %0d requests", env.statuses_seen, requests));
        cases_run++;
      end
      env.dut_single_shot = 0;
    endtask
  endclass

endpackage
