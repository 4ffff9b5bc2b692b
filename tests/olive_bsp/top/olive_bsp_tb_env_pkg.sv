// Environment of the olive_bsp top bench: a bit-strobe source in place of the bit-timing engine,
// a wired-AND bit bus with per-node error injection, behavioural nodes, the host side of the
// block under test and a clock-by-clock comparison of every output with the reference model.
`timescale 1ns / 1ps
package olive_bsp_tb_env_pkg;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;
  import olive_bsp_tb_node_pkg::*;
  import olive_bsp_tb_ref_pkg::*;

  // Bit timing of the stand-in bit engine: a transmit point at the first clock of each bit and
  // one sample point later in the bit; the last clock of a bit is the worst case (the next
  // transmit point follows the sample point in the very next clock)
  class bit_strobe_source;
    int fixed_length;
    int fixed_sample;
    int min_length;
    int max_length;
    int worst_case_percent;
    int position;
    int length;
    int sample;
    longint worst_case_bits;
    longint bits;

    function new();
      worst_case_bits = 0;
      bits = 0;
      configure_fixed(16, 13);
      position = 0;
      choose();
    endfunction

    // A new timing takes effect at the next bit; the bit in progress keeps its length
    function void configure_fixed(input int clocks, input int sample_clock);
      fixed_length = clocks;
      fixed_sample = sample_clock;
    endfunction

    function void configure_random(input int shortest, input int longest, input int worst_percent);
      fixed_length = 0;
      min_length = shortest;
      max_length = longest;
      worst_case_percent = worst_percent;
    endfunction

    function void choose();
      if (fixed_length > 0) begin
        length = fixed_length;
        sample = fixed_sample;
      end else begin
        length = $urandom_range(min_length, max_length);
        if ($urandom_range(0, 99) < worst_case_percent) sample = length - 1;
        else sample = $urandom_range(1, length - 1);
      end
      if (sample == length - 1) worst_case_bits++;
    endfunction

    function int min_bit_clocks();
      return (fixed_length > 0) ? fixed_length : min_length;
    endfunction

    function void tick(output bit tx_point, output bit sample_point);
      tx_point = (position == 0);
      sample_point = (position == sample);
      position++;
      if (position == length) begin
        position = 0;
        bits++;
        choose();
      end
    endfunction
  endclass

  typedef enum {
    INJ_FLIP,
    INJ_DOMINANT,
    INJ_RECESSIVE
  } inject_action_e;

  // One disturbance: when the trigger node's current bit is at the field and index (a stuff bit
  // or a frame bit as chosen), the bit seen by the nodes in the view mask is flipped or forced
  // for a number of bits. View 0 is the block under test, view k the k-th behavioural node.
  class injection;
    string label;
    bit trigger_on_dut;
    // A node whose position triggers instead (SOF is a position only for its sender)
    protocol_engine trigger_engine;
    field_e field;
    int index;
    int on_stuff;
    int skip;
    longint view_mask;
    inject_action_e action;
    int bits;
    int remaining;
    bit fired;

    function new(input string name, input bit on_dut, input field_e at_field, input int at_index,
                 input int stuff_bit, input longint mask, input inject_action_e what,
                 input int count);
      label = name;
      trigger_on_dut = on_dut;
      trigger_engine = null;
      field = at_field;
      index = at_index;
      on_stuff = stuff_bit;
      skip = 0;
      view_mask = mask;
      action = what;
      bits = count;
      remaining = 0;
      fired = 0;
    endfunction

    function bit triggers(input protocol_engine engine);
      if (fired) return 0;
      // A negative index stands for any bit of a frame (used with stuff bits)
      if (index >= 0 && (engine.field != field || engine.index != index)) return 0;
      if (index < 0 && !engine.in_frame(engine.field)) return 0;
      if (on_stuff >= 0 && engine.current_is_stuff != on_stuff[0]) return 0;
      if (skip > 0) begin
        skip--;
        return 0;
      end
      return 1;
    endfunction

    function bit apply(input bit value);
      case (action)
        INJ_FLIP: return !value;
        INJ_DOMINANT: return DOMINANT;
        default: return RECESSIVE;
      endcase
    endfunction
  endclass

  localparam realtime CLOCK_PERIOD = 25ns;
  localparam longint ALL_VIEWS = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint DUT_VIEW = 64'h1;

  typedef struct {
    string  sender;
    frame_t frame;
    longint bit_number;
  } completion_t;

  typedef enum {
    RX_ALWAYS,
    RX_RANDOM,
    RX_DELAYED,
    RX_NEVER
  } rx_policy_e;

  class bench_env;
    virtual olive_bsp_tb_if vif;
    string tb_name;
    bit dut_present;
    bit_strobe_source source;
    reference_model reference;
    error_counters dut_counters;
    can_node nodes[$];
    can_node observer;
    injection injections[$];
    frame_generator generator;

    // Inputs of the block under test that the scenario sets
    bit dut_listen_only;
    bit dut_loopback;
    bit dut_self_rx;
    bit dut_single_shot;
    bit dut_force_passive;
    bit dut_force_bus_off;
    bit rst_n;
    bit reset_seen;
    bit abort_request;
    bit host_paused;
    rx_policy_e rx_policy;
    int rx_ready_percent;
    int rx_delay_clocks;
    int rx_wait;

    // Host side of the block under test
    frame_t host_queue[$];
    frame_t host_accepted[$];
    int statuses_seen;
    tx_status_e dut_statuses[$];
    frame_t dut_received[$];
    int overruns;
    int arb_losses;
    int dut_errors_seen;
    dut_outputs_t first_error;
    fc_kind_e first_event;
    int dut_events_seen;
    int dut_events_total;
    fc_kind_e dut_events[$];

    // Bus state of the current bit
    bit latched_bit;
    bit latched_enable;
    bit raw_bit;
    bit views[$];
    bit stuck_dominant;
    longint clock_count;
    longint bit_count;
    bit bus_trace[$];
    int quiet_bits;
    // A bench that runs past this many bits or clocks has hung: it reports and fails
    longint watchdog_bits;
    longint watchdog_clocks;
    string phase;
    bit step_passive;
    bit step_listen_only;
    bit step_bus_off;
    int flag_checks;
    int flag_errors;

    // Measurements and logs
    completion_t completions[$];
    longint last_eof_bit;
    bit eof_pending;
    bit gap_measure;
    int expected_gap;
    bit bus_off_seen;
    int gaps[$];
    int gap_errors;

    // Verdict
    int errors;
    int cases;
    int mismatch_bit;
    int mismatch_fc;
    int mismatch_err;
    int mismatch_arb;
    int mismatch_rx;
    int mismatch_status;
    int mismatch_other;
    int details_printed;
    int max_details;
    bit previous_tx_bit;
    bit previous_tx_enable;
    bit previous_was_step;

    function new(input string name, input virtual olive_bsp_tb_if pins, input bit with_dut);
      tb_name = name;
      vif = pins;
      dut_present = with_dut;
      source = new();
      reference = new();
      dut_counters = new();
      observer = new("observer");
      observer.listen_only = 1;
      generator = new();
      dut_listen_only = 0;
      dut_loopback = 0;
      dut_self_rx = 0;
      dut_single_shot = 0;
      dut_force_passive = 0;
      dut_force_bus_off = 0;
      rst_n = 0;
      reset_seen = 0;
      abort_request = 0;
      host_paused = 0;
      rx_policy = RX_ALWAYS;
      rx_ready_percent = 50;
      rx_delay_clocks = 0;
      rx_wait = 0;
      statuses_seen = 0;
      overruns = 0;
      arb_losses = 0;
      dut_errors_seen = 0;
      dut_events_seen = 0;
      dut_events_total = 0;
      latched_bit = RECESSIVE;
      latched_enable = 0;
      raw_bit = RECESSIVE;
      stuck_dominant = 0;
      clock_count = 0;
      bit_count = 0;
      quiet_bits = 0;
      watchdog_bits = 2_000_000;
      watchdog_clocks = 20_000_000;
      phase = "start";
      flag_checks = 0;
      flag_errors = 0;
      eof_pending = 0;
      gap_measure = 0;
      expected_gap = CAN_INTERMISSION_BITS;
      bus_off_seen = 0;
      gap_errors = 0;
      errors = 0;
      cases = 0;
      mismatch_bit = 0;
      mismatch_fc = 0;
      mismatch_err = 0;
      mismatch_arb = 0;
      mismatch_rx = 0;
      mismatch_status = 0;
      mismatch_other = 0;
      details_printed = 0;
      max_details = 40;
      previous_was_step = 0;
      drive_reset_values();
    endfunction

    // Reset low and quiet inputs from time 0, before the first rising edge
    function void drive_reset_values();
      vif.rst_n = 0;
      vif.sample_point = 0;
      vif.sampled_bit = RECESSIVE;
      vif.bit_error = 0;
      vif.tx_point = 0;
      vif.listen_only = 0;
      vif.loopback = 0;
      vif.self_rx = 0;
      vif.single_shot = 0;
      vif.error_passive = 0;
      vif.bus_off = 0;
      vif.tx_valid = 0;
      vif.tx_frame = '0;
      vif.tx_abort = 0;
      vif.rx_ready = 0;
    endfunction

    function can_node add_node(input string name);
      can_node node;
      node = new(name);
      nodes.push_back(node);
      return node;
    endfunction

    function void fail(input string text);
      errors++;
      if (details_printed < max_details) begin
        $display("ERROR %0t bit %0d: %s", $time, bit_count, text);
        details_printed++;
      end
    endfunction

    function void check(input bit condition, input string text);
      cases++;
      if (!condition) fail(text);
    endfunction

    // Outputs of the block: its pins, or the model itself when the bench checks its models alone
    function dut_outputs_t dut_outputs();
      dut_outputs_t pins;
      if (!dut_present) return reference.out;
      pins.tx_bit = vif.tx_bit;
      pins.tx_enable = vif.tx_enable;
      pins.tx_ready = vif.tx_ready;
      pins.tx_status_valid = vif.tx_status_valid;
      pins.tx_status = tx_status_e'(vif.tx_status);
      pins.rx_valid = vif.rx_valid;
      pins.rx_frame = vif.rx_frame;
      pins.rx_overrun = vif.rx_overrun;
      pins.arb_lost_valid = vif.arb_lost_valid;
      pins.arb_lost_pos = vif.arb_lost_pos;
      pins.err_valid = vif.err_valid;
      pins.err_kind = err_kind_e'(vif.err_kind);
      pins.err_tx = vif.err_tx;
      pins.err_field = field_e'(vif.err_field);
      pins.err_index = vif.err_index;
      pins.fc_valid = vif.fc_valid;
      pins.fc_kind = fc_kind_e'(vif.fc_kind);
      pins.sof = vif.sof;
      pins.eof = vif.eof;
      pins.transmitting = vif.transmitting;
      pins.receiving = vif.receiving;
      pins.idle = vif.idle;
      pins.integrated = vif.integrated;
      pins.error_frame = vif.error_frame;
      return pins;
    endfunction

    function string position_text();
      return $sformatf(
          "model at %s.%0d%s",
          reference.engine.field.name(),
          reference.engine.index,
          reference.engine.current_is_stuff ? " stuff" : ""
      );
    endfunction

    function void mismatch(ref int counter, input string what);
      counter++;
      fail($sformatf("%s (%s)", what, position_text()));
    endfunction

    // Every output against the model's prediction for this clock
    function void compare(input dut_outputs_t pins);
      dut_outputs_t want;
      want = reference.out;
      if (pins.tx_bit != want.tx_bit || pins.tx_enable != want.tx_enable)
        mismatch(mismatch_bit, $sformatf(
                 "tx_bit/enable %b%b, model %b%b",
                 pins.tx_bit,
                 pins.tx_enable,
                 want.tx_bit,
                 want.tx_enable
                 ));
      if (pins.fc_valid != want.fc_valid || (want.fc_valid && pins.fc_kind != want.fc_kind))
        mismatch(mismatch_fc, $sformatf(
                 "fc_valid %b %s, model %b %s",
                 pins.fc_valid,
                 pins.fc_kind.name(),
                 want.fc_valid,
                 want.fc_kind.name()
                 ));
      if (pins.err_valid != want.err_valid || pins.err_kind != want.err_kind ||
          pins.err_tx != want.err_tx || pins.err_field != want.err_field ||
          pins.err_index != want.err_index)
        mismatch(mismatch_err, $sformatf(
                 "error capture %b %s tx %b %s.%0d, model %b %s tx %b %s.%0d",
                 pins.err_valid,
                 pins.err_kind.name(),
                 pins.err_tx,
                 pins.err_field.name(),
                 pins.err_index,
                 want.err_valid,
                 want.err_kind.name(),
                 want.err_tx,
                 want.err_field.name(),
                 want.err_index
                 ));
      if (pins.arb_lost_valid != want.arb_lost_valid || pins.arb_lost_pos != want.arb_lost_pos)
        mismatch(mismatch_arb, $sformatf(
                 "arbitration lost %b pos %0d, model %b pos %0d",
                 pins.arb_lost_valid,
                 pins.arb_lost_pos,
                 want.arb_lost_valid,
                 want.arb_lost_pos
                 ));
      if (pins.rx_valid != want.rx_valid || pins.rx_overrun != want.rx_overrun ||
          (want.rx_valid && pins.rx_frame != want.rx_frame))
        mismatch(mismatch_rx, $sformatf(
                 "rx valid %b overrun %b %s, model %b %b %s",
                 pins.rx_valid,
                 pins.rx_overrun,
                 frame_text(
                     pins.rx_frame
                 ),
                 want.rx_valid,
                 want.rx_overrun,
                 frame_text(
                     want.rx_frame
                 )
                 ));
      if (pins.tx_status_valid != want.tx_status_valid || pins.tx_status != want.tx_status ||
          pins.tx_ready != want.tx_ready)
        mismatch(mismatch_status, $sformatf(
                 "tx status %b %s ready %b, model %b %s ready %b",
                 pins.tx_status_valid,
                 pins.tx_status.name(),
                 pins.tx_ready,
                 want.tx_status_valid,
                 want.tx_status.name(),
                 want.tx_ready
                 ));
      if (pins.sof != want.sof || pins.eof != want.eof || pins.transmitting != want.transmitting ||
          pins.receiving != want.receiving || pins.idle != want.idle ||
          pins.integrated != want.integrated || pins.error_frame != want.error_frame)
        mismatch(mismatch_other, $sformatf(
                 "sof %b eof %b levels t%b r%b i%b g%b e%b, model %b %b t%b r%b i%b g%b e%b",
                 pins.sof,
                 pins.eof,
                 pins.transmitting,
                 pins.receiving,
                 pins.idle,
                 pins.integrated,
                 pins.error_frame,
                 want.sof,
                 want.eof,
                 want.transmitting,
                 want.receiving,
                 want.idle,
                 want.integrated,
                 want.error_frame
                 ));
      // Bit contract: the next bit changes only in the clock after a step; enable 0 is recessive
      if (!previous_was_step && (pins.tx_bit != previous_tx_bit ||
                                 pins.tx_enable != previous_tx_enable))
        mismatch(mismatch_bit, "tx_bit/enable changed outside the clock after a step");
      if (!pins.tx_enable && pins.tx_bit != RECESSIVE)
        mismatch(mismatch_bit, "dominant tx_bit with enable 0");
      previous_tx_bit = pins.tx_bit;
      previous_tx_enable = pins.tx_enable;
    endfunction

    function node_modes_t dut_modes();
      node_modes_t modes;
      modes.listen_only = dut_listen_only;
      modes.loopback = dut_loopback;
      modes.self_rx = dut_self_rx;
      modes.error_passive = dut_force_passive || dut_counters.passive();
      modes.bus_off = dut_force_bus_off || dut_counters.bus_off();
      return modes;
    endfunction

    function protocol_engine trigger_of(input injection disturbance);
      if (disturbance.trigger_engine != null) return disturbance.trigger_engine;
      return disturbance.trigger_on_dut ? reference.engine : observer.engine;
    endfunction

    // The wired-AND bus for the bit starting now, and what each node samples
    function void start_bit(input dut_outputs_t pins);
      bit value;
      latched_bit = pins.tx_bit;
      latched_enable = pins.tx_enable;
      value = (reset_seen && latched_enable) ? latched_bit : RECESSIVE;
      foreach (nodes[i]) value = value & nodes[i].drive();
      if (stuck_dominant) value = DOMINANT;
      raw_bit = value;
      views.delete();
      for (int i = 0; i <= nodes.size(); i++) views.push_back(value);
      foreach (injections[k]) begin
        if (injections[k].remaining == 0 && injections[k].triggers(trigger_of(injections[k]))) begin
          injections[k].fired = 1;
          injections[k].remaining = injections[k].bits;
        end
        if (injections[k].remaining > 0) begin
          for (int i = 0; i < views.size(); i++) begin
            if (injections[k].view_mask[i]) views[i] = injections[k].apply(views[i]);
          end
          injections[k].remaining--;
        end
      end
    endfunction

    function void sample_bit(input dut_outputs_t pins);
      step_result_t result;
      foreach (nodes[i]) begin
        result = nodes[i].step(views[i+1]);
        if (result.done) completions.push_back('{nodes[i].name, nodes[i].sent[$], bit_count});
      end
      void'(observer.step(raw_bit));
      bus_trace.push_back(raw_bit);
      bit_count++;
      if (bit_count == watchdog_bits) begin
        fail($sformatf("time-out in %s after %0d bits", phase, bit_count));
        report();
        $finish;
      end
      quiet_bits = (everyone_idle() && bus_quiet()) ? quiet_bits + 1 : 0;
    endfunction

    // Host side, from the pins of this clock
    function void host_inputs(input dut_outputs_t pins, ref dut_inputs_t in);
      in.tx_valid = !host_paused && host_queue.size() > 0;
      in.tx_frame = in.tx_valid ? host_queue[0] : {FRAME_W / 3{3'b101}};
      if (in.tx_valid && pins.tx_ready) host_accepted.push_back(host_queue.pop_front());
      in.tx_abort   = abort_request;
      abort_request = 0;
      case (rx_policy)
        RX_ALWAYS: in.rx_ready = 1;
        RX_RANDOM: in.rx_ready = ($urandom_range(0, 99) < rx_ready_percent);
        RX_DELAYED: begin
          in.rx_ready = pins.rx_valid && rx_wait >= rx_delay_clocks;
          rx_wait = pins.rx_valid && !in.rx_ready ? rx_wait + 1 : 0;
        end
        default:   in.rx_ready = 0;
      endcase
      if (pins.rx_valid && in.rx_ready) dut_received.push_back(pins.rx_frame);
    endfunction

    function void record_outputs(input dut_outputs_t pins);
      if (pins.tx_status_valid) begin
        dut_statuses.push_back(pins.tx_status);
        if (statuses_seen < host_accepted.size()) begin
          if (pins.tx_status == TXS_SENT)
            completions.push_back('{"dut", host_accepted[statuses_seen], bit_count});
        end else begin
          fail("transmit status without an accepted request");
        end
        statuses_seen++;
      end
      if (pins.rx_overrun) overruns++;
      if (pins.arb_lost_valid) arb_losses++;
      if (pins.err_valid) begin
        // The flag starts in the bit after the detection: the bit loaded in that step
        if (!step_bus_off) begin
          bit active;
          active = !step_passive && !step_listen_only;
          flag_checks++;
          if (pins.tx_enable != active || pins.tx_bit != !active) begin
            flag_errors++;
            fail($sformatf(
                 "%s error: next bit %b enable %b, the first bit of a%s flag expected",
                 pins.err_kind.name(),
                 pins.tx_bit,
                 pins.tx_enable,
                 active ? "n active" : " passive"
                 ));
          end
        end
        if (dut_errors_seen == 0) first_error = pins;
        dut_errors_seen++;
      end
      if (pins.fc_valid && dut_events_seen == 0) first_event = pins.fc_kind;
      if (pins.fc_valid) begin
        dut_events_seen++;
        dut_events_total++;
        dut_events.push_back(pins.fc_kind);
      end
      // Back-to-back timing: recessive bits between the last EOF bit and the next SOF
      if (pins.eof) begin
        last_eof_bit = bit_count - 1;
        eof_pending  = 1;
      end
      if (pins.sof && eof_pending) begin
        eof_pending = 0;
        if (gap_measure && pins.transmitting) begin
          int gap;
          bit all_recessive;
          gap = int'(bit_count - 1 - last_eof_bit - 1);
          all_recessive = 1;
          for (longint b = last_eof_bit + 1; b < bit_count - 1; b++)
          if (bus_trace[b] != RECESSIVE) all_recessive = 0;
          gaps.push_back(gap);
          if (gap != expected_gap || !all_recessive) gap_errors++;
        end
      end
      if (pins.sof && !pins.transmitting) eof_pending = 0;
    endfunction

    // One clock: compare, bit strobes, bus, host, model, then drive the pins
    // Called by the bench on every falling clock edge
    function void cycle();
      dut_inputs_t in;
      dut_outputs_t pins;
      bit tx_point;
      bit sample_point;
      pins = dut_outputs();
      if (dut_present && reset_seen) compare(pins);
      if (reset_seen) record_outputs(pins);
      in = '{default: 0};
      in.rst_n = rst_n;
      source.tick(tx_point, sample_point);
      in.tx_point = tx_point;
      if (tx_point) start_bit(pins);
      if (sample_point) begin
        in.sample_point = 1;
        in.sampled_bit = views[0];
        in.bit_error = reset_seen && latched_enable && views[0] != latched_bit;
        sample_bit(pins);
      end else begin
        in.sampled_bit = RECESSIVE;
      end
      begin
        node_modes_t modes;
        modes = dut_modes();
        in.listen_only = modes.listen_only;
        in.loopback = modes.loopback;
        in.self_rx = modes.self_rx;
        in.error_passive = modes.error_passive;
        in.bus_off = modes.bus_off;
        if (modes.bus_off) bus_off_seen = 1;
        if (sample_point) begin
          step_passive = modes.error_passive;
          step_listen_only = modes.listen_only;
          step_bus_off = modes.bus_off;
        end
      end
      in.single_shot = dut_single_shot;
      host_inputs(pins, in);
      if (!rst_n) begin
        in.tx_valid = 0;
        in.tx_abort = 0;
      end
      reference.clock(in);
      previous_was_step = in.sample_point && rst_n;
      if (!rst_n) begin
        reset_seen = 1;
        latched_bit = RECESSIVE;
        latched_enable = 0;
        previous_tx_bit = RECESSIVE;
        previous_tx_enable = 0;
        previous_was_step = 1;
      end
      if (reference.out.fc_valid) dut_counters.apply(reference.out.fc_kind);
      // Written at the falling edge, so blocking writes reach the block before its rising edge
      vif.rst_n = in.rst_n;
      vif.sample_point = in.sample_point;
      vif.sampled_bit = in.sampled_bit;
      vif.bit_error = in.bit_error;
      vif.tx_point = in.tx_point;
      vif.listen_only = in.listen_only;
      vif.loopback = in.loopback;
      vif.self_rx = in.self_rx;
      vif.single_shot = in.single_shot;
      vif.error_passive = in.error_passive;
      vif.bus_off = in.bus_off;
      vif.tx_valid = in.tx_valid;
      vif.tx_frame = in.tx_frame;
      vif.tx_abort = in.tx_abort;
      vif.rx_ready = in.rx_ready;
      clock_count++;
      if (clock_count == watchdog_clocks) begin
        fail($sformatf("time-out in %s after %0d clocks", phase, clock_count));
        report();
        $finish;
      end
      if (reference.engine.model_faults + reference.model_faults > 0) begin
        fail("reference model broke one of its own rules");
        reference.engine.model_faults = 0;
        reference.model_faults = 0;
      end
    endfunction

    // Scenarios poll at a fraction of the shortest bit; the clocks themselves run in the
    // bench's clock process, which keeps the coroutine overhead of the waits low
    task automatic run_clocks(input int count);
      #(CLOCK_PERIOD * count);
    endtask

    task automatic poll();
      int clocks;
      clocks = source.min_bit_clocks() / 2;
      #(CLOCK_PERIOD * ((clocks > 0) ? clocks : 1));
    endtask

    task automatic run_bits(input int count);
      longint target;
      target = bit_count + count;
      while (bit_count < target) poll();
    endtask

    task automatic reset_dut(input int clocks);
      rst_n = 0;
      run_clocks(clocks);
      rst_n = 1;
    endtask

    function bit everyone_idle();
      if (host_queue.size() > 0 || reference.busy()) return 0;
      foreach (nodes[i]) if (nodes[i].busy()) return 0;
      foreach (injections[k]) if (injections[k].remaining > 0) return 0;
      return 1;
    endfunction

    function bit bus_quiet();
      if (!(reference.engine.field inside {FLD_IDLE, FLD_INTEGRATE, FLD_BUS_OFF})) return 0;
      foreach (nodes[i])
      if (!(nodes[i].engine.field inside {FLD_IDLE, FLD_INTEGRATE, FLD_BUS_OFF})) return 0;
      return 1;
    endfunction

    // Runs until every queue is empty and the bus has been idle for a while; a time-out fails
    task automatic run_until_quiet(input int max_bits, input string what);
      longint start;
      start = bit_count;
      quiet_bits = 0;
      while (quiet_bits < 12) begin
        poll();
        if (bit_count - start > max_bits) begin
          fail($sformatf("%s: not finished after %0d bits", what, max_bits));
          return;
        end
      end
    endtask

    function void clear_logs();
      host_accepted.delete();
      statuses_seen = 0;
      dut_statuses.delete();
      dut_received.delete();
      completions.delete();
      dut_events.delete();
      overruns = 0;
      arb_losses = 0;
      dut_errors_seen = 0;
      dut_events_seen = 0;
      injections.delete();
      foreach (nodes[i]) begin
        nodes[i].received.delete();
        nodes[i].sent.delete();
        nodes[i].lost_count  = 0;
        nodes[i].error_count = 0;
      end
    endfunction

    function void figure(input string name, input string value, input string target,
                         input string note);
      $display("FIGURE %s %s=%s target=%s %s", tb_name, name, value, target, note);
    endfunction

    // Mode inputs change only while the block is idle (or not integrated)
    task automatic wait_idle();
      longint start;
      start = bit_count;
      while (!(reference.engine.field inside {FLD_IDLE, FLD_INTEGRATE, FLD_BUS_OFF})) begin
        poll();
        if (bit_count - start > 5000) begin
          fail("block not idle within 5000 bits");
          return;
        end
      end
    endtask

    // Runs until the block's model is at a position with its request on the bus
    task automatic run_until_on_bus(input field_e field, input int max_bits);
      longint start;
      start = bit_count;
      while (!(reference.on_bus && reference.engine.field == field)) begin
        poll();
        if (bit_count - start > max_bits) begin
          fail($sformatf("request not on the bus at %s within %0d bits", field.name(), max_bits));
          return;
        end
      end
    endtask

    function void report();
      int mismatches;
      mismatches = mismatch_bit + mismatch_fc + mismatch_err + mismatch_arb + mismatch_rx +
          mismatch_status + mismatch_other;
      $display("INFO %s: %0d clocks, %0d bits, %0d with the transmit point right after the %s",
               tb_name, clock_count, bit_count, source.worst_case_bits, "sample point");
      $display("INFO %s: mismatches bit %0d fc %0d err %0d arb %0d rx %0d status %0d other %0d",
               tb_name, mismatch_bit, mismatch_fc, mismatch_err, mismatch_arb, mismatch_rx,
               mismatch_status, mismatch_other);
      if (!dut_present) $display("INFO %s: models only, no block under test", tb_name);
      cases += (mismatches == 0) ? 1 : 0;
      $display("RESULT %s cases=%0d errors=%0d", tb_name, cases, errors);
    endfunction
  endclass

endpackage
