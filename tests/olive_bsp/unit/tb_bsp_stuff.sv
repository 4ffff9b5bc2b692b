// Unit test of olive_bsp_stuff: a cycle model of the stuff monitor written from the specification,
// checked every clock, and an independent stuffing encoder that names where each stuff bit is due.
// Directed runs of every length of both levels, the region's ends, clear, then random streams.
`timescale 1ns / 1ps
module tb_bsp_stuff;
  import olive_bsp_pkg::*;

  localparam time HALF_PERIOD = 12.5ns;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int MAX_GAP_CLOCKS = 3;
  localparam int RANDOM_FRAMES = 3000;
  localparam int GARBAGE_STEPS = 20000;
  localparam int MAX_FRAME_BITS = 120;
  localparam int TRAILING_BITS = 12;
  localparam int PER_MILLE = 1000;
  localparam int ERROR_PER_MILLE = 150;
  localparam int CLEAR_PER_MILLE = 100;
  localparam int RESET_PER_MILLE = 30;
  localparam int LONG_RUN_PER_MILLE = 400;

  logic clk;
  logic rst_n;
  logic step;
  logic bus_bit;
  logic sof;
  logic last;
  logic clear;
  logic stuff_bit;
  logic stuff_error;
  logic next_stuff;
  logic stuff_value;

  olive_bsp_stuff dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step(step),
      .i_bit(bus_bit),
      .i_sof(sof),
      .i_last(last),
      .i_clear(clear),
      .o_stuff_bit(stuff_bit),
      .o_stuff_error(stuff_error),
      .o_next_stuff(next_stuff),
      .o_stuff_value(stuff_value)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int   cases;
  int   errors;
  int   stuff_bits_seen;
  int   stuff_errors_seen;
  int   tail_stuff_seen;

  // Cycle model of the specification's state: monitor on, tail, run length, previous bit
  bit   model_known;
  bit   model_on;
  bit   model_tail;
  int   model_run;
  logic model_prev;
  // Outputs as seen in the last step clock, before its edge
  logic seen_stuff_bit;
  logic seen_stuff_error;
  logic seen_next_stuff;
  logic seen_stuff_value;

  function automatic void check(bit condition, string what);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic bit model_stuff_bit();
    return model_on && model_run == STUFF_WIDTH;
  endfunction

  // The model's state after a step, without the clear (o_next_stuff ignores i_clear)
  function automatic void model_after(
      input logic bit_value, input logic sof_now, input logic last_now, output bit on_after,
      output bit tail_after, output int run_after, output logic prev_after);
    on_after   = model_on;
    tail_after = model_tail;
    run_after  = model_run;
    prev_after = model_prev;
    if (sof_now) begin
      on_after   = 1'b1;
      run_after  = 1;
      prev_after = bit_value;
      tail_after = 1'b0;
    end else if (model_on) begin
      if (model_stuff_bit()) begin
        run_after  = 1;
        prev_after = bit_value;
        if (model_tail) on_after = 1'b0;
      end else begin
        run_after  = (bit_value == model_prev) ? model_run + 1 : 1;
        prev_after = bit_value;
        if (last_now) begin
          tail_after = 1'b1;
          on_after   = (run_after == STUFF_WIDTH);
        end
      end
    end
  endfunction

  // Checks the outputs against the model in the clock before the edge, then loads the model
  task automatic cycle(input logic step_now, input logic bit_value, input logic sof_now,
                       input logic last_now, input logic clear_now, input logic rst_now);
    bit   on_after;
    bit   tail_after;
    int   run_after;
    logic prev_after;
    step = step_now;
    bus_bit = bit_value;
    sof = sof_now;
    last = last_now;
    clear = clear_now;
    rst_n = ~rst_now;
    #1;
    if (step_now) begin
      seen_stuff_bit   = stuff_bit;
      seen_stuff_error = stuff_error;
      seen_next_stuff  = next_stuff;
      seen_stuff_value = stuff_value;
    end
    if (model_known) begin
      check(stuff_bit === model_stuff_bit(), $sformatf(
            "o_stuff_bit %b, model %b (run %0d, on %b)",
            stuff_bit,
            model_stuff_bit(),
            model_run,
            model_on
            ));
      check(stuff_error === (step_now && model_stuff_bit() && bit_value == model_prev), $sformatf(
            "o_stuff_error %b in a %s clock, bit %b previous %b stuff %b",
            stuff_error,
            step_now ? "step" : "non-step",
            bit_value,
            model_prev,
            model_stuff_bit()
            ));
      if (step_now) begin
        model_after(bit_value, sof_now, last_now, on_after, tail_after, run_after, prev_after);
        check(next_stuff === (on_after && run_after == STUFF_WIDTH), $sformatf(
              "o_next_stuff %b, model %b", next_stuff, on_after && run_after == STUFF_WIDTH));
        if (next_stuff === 1'b1)
          check(stuff_value === ~bit_value, $sformatf(
                "o_stuff_value %b after bit %b", stuff_value, bit_value));
      end
    end
    @(posedge clk);
    if (rst_now) begin
      model_known = 1'b1;
      model_on = 1'b0;
      model_tail = 1'b0;
      model_run = 0;
      model_prev = RECESSIVE;
    end else if (step_now && model_known) begin
      model_after(bit_value, sof_now, last_now, on_after, tail_after, run_after, prev_after);
      model_on   = clear_now ? 1'b0 : on_after;
      model_tail = tail_after;
      model_run  = run_after;
      model_prev = prev_after;
    end
    #1;
  endtask

  // Non-step clocks carry random values on every input: the monitor must ignore them
  task automatic gap(input int clocks);
    for (int i = 0; i < clocks; i++) begin
      cycle(1'b0, 1'($urandom), 1'($urandom), 1'($urandom), 1'($urandom), 1'b0);
    end
  endtask

  task automatic bus_step(input logic bit_value, input logic sof_now, input logic last_now,
                          input logic clear_now);
    gap($urandom_range(MAX_GAP_CLOCKS));
    cycle(1'b1, bit_value, sof_now, last_now, clear_now, 1'b0);
  endtask

  task automatic do_reset(input int clocks);
    for (int i = 0; i < clocks; i++) cycle(1'($urandom), 1'($urandom), 1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  // Independent encoder: sends the frame bits (the first one is SOF) with a stuff bit after each
  // five equal bus bits, up to and including the one due after the last frame bit, and checks the
  // monitor's stuff flags against it. error_at >= 0 makes the stuff bit at that frame-bit index
  // equal to the previous bit (a sixth equal bit): the stuff error, and the frame is cleared there.
  task automatic send_frame(input bit frame_bits[$], input int error_at, input int clear_at,
                            input string label);
    logic previous;
    int   run;
    bit   stopped;
    previous = RECESSIVE;
    run = 0;
    stopped = 1'b0;
    for (int index = 0; index < frame_bits.size() && !stopped; index++) begin
      logic value;
      bit   is_last;
      value   = frame_bits[index];
      is_last = (index == frame_bits.size() - 1);
      if (index == clear_at) begin
        bus_step(value, 1'b0, 1'b0, 1'b1);
        stopped = 1'b1;
        break;
      end
      bus_step(value, index == 0, is_last, 1'b0);
      check(seen_stuff_bit === 1'b0, $sformatf(
            "%s: frame bit %0d flagged as a stuff bit", label, index));
      run = (index > 0 && value == previous) ? run + 1 : 1;
      previous = value;
      check(seen_next_stuff === (run == STUFF_WIDTH), $sformatf(
            "%s: after frame bit %0d (run %0d) o_next_stuff %b", label, index, run, seen_next_stuff
            ));
      if (run == STUFF_WIDTH) begin
        logic stuff_level;
        bit   make_error;
        make_error  = (index == error_at);
        stuff_level = make_error ? previous : ~previous;
        check(seen_stuff_value === ~previous, $sformatf(
              "%s: stuff value %b after %b", label, seen_stuff_value, previous));
        bus_step(stuff_level, 1'b0, 1'b0, make_error);
        check(seen_stuff_bit === 1'b1, $sformatf(
              "%s: stuff bit after frame bit %0d not flagged", label, index));
        check(seen_stuff_error === make_error, $sformatf(
              "%s: stuff bit after frame bit %0d: o_stuff_error %b, expected %b",
              label,
              index,
              seen_stuff_error,
              make_error
              ));
        stuff_bits_seen++;
        if (is_last) tail_stuff_seen++;
        if (make_error) begin
          stuff_errors_seen++;
          stopped = 1'b1;
        end
        run = 1;
        previous = stuff_level;
      end
    end
    // After the region (or a clear) nothing is stuffed, whatever the bus holds
    for (int index = 0; index < TRAILING_BITS; index++) begin
      logic value;
      value = ($urandom_range(1)) ? RECESSIVE : 1'($urandom);
      bus_step(value, 1'b0, 1'b0, 1'b0);
      check(seen_stuff_bit === 1'b0 && seen_next_stuff === 1'b0, $sformatf(
            "%s: stuffing %0d bits after the region (stuff %b, next %b)",
            label,
            index,
            seen_stuff_bit,
            seen_next_stuff
            ));
    end
  endtask

  // Frame bits: SOF, then runs of the given level and lengths, alternating
  function automatic void runs_frame(input logic first_level, input int lengths[$],
                                     output bit frame_bits[$]);
    logic level;
    frame_bits = {};
    frame_bits.push_back(DOMINANT);
    level = first_level;
    foreach (lengths[k]) begin
      for (int i = 0; i < lengths[k]; i++) frame_bits.push_back(level);
      level = ~level;
    end
  endfunction

  task automatic directed();
    bit frame_bits[$];
    int lengths[$];
    // Every run length 1..5 of both levels (a bus run of five is then followed by a stuff bit)
    for (int level = 0; level < 2; level++) begin
      for (int length = 1; length <= STUFF_WIDTH; length++) begin
        lengths = {2, length, 3, length, 1};
        runs_frame(1'(level), lengths, frame_bits);
        send_frame(frame_bits, -1, -1, $sformatf("run %0d of level %0d", length, level));
      end
    end
    // Run of six equal bits on the bus: the sixth is a stuff bit equal to the previous one
    for (int level = 0; level < 2; level++) begin
      lengths = {1, 5, 3};
      runs_frame(1'(level), lengths, frame_bits);
      // frame bit 6 ends the run of five frame bits of the first level after SOF's run of one
      send_frame(frame_bits, 1 + 1 + 4, -1, $sformatf("sixth equal bit of level %0d", level));
    end
    // SOF starts the run: SOF and four dominant bits call for a stuff bit
    lengths = {4, 2, 6};
    runs_frame(DOMINANT, lengths, frame_bits);
    send_frame(frame_bits, -1, -1, "SOF in the first run");
    // Runs longer than five frame bits span stuff bits (7, 10, 11, 15, 20)
    lengths = {7, 10, 11, 15, 20, 2};
    runs_frame(RECESSIVE, lengths, frame_bits);
    send_frame(frame_bits, -1, -1, "runs spanning stuff bits");
    lengths = {9, 4, 16};
    runs_frame(DOMINANT, lengths, frame_bits);
    send_frame(frame_bits, -1, -1, "dominant runs spanning stuff bits");
    // End of the region: last CRC bit ends a run of five (a stuff bit follows), or of four, or
    // of one; then no stuffing
    for (int length = 1; length <= STUFF_WIDTH; length++) begin
      for (int level = 0; level < 2; level++) begin
        lengths = {3, 2, length};
        runs_frame(1'(level), lengths, frame_bits);
        send_frame(frame_bits, -1, -1, $sformatf(
                   "last bit ends a run of %0d of level %0d", length, (level + 1) % 2));
      end
    end
    // A stuff error on the stuff bit after the last CRC bit
    lengths = {3, 5};
    runs_frame(RECESSIVE, lengths, frame_bits);
    send_frame(frame_bits, frame_bits.size() - 1, -1, "stuff error after the last CRC bit");
    // Clear in the middle of a run and right where a stuff bit is due
    lengths = {3, 5, 5, 5};
    runs_frame(RECESSIVE, lengths, frame_bits);
    send_frame(frame_bits, -1, 6, "clear in a run");
    send_frame(frame_bits, -1, 9, "clear after a stuff bit");
    // A new SOF while the monitor is on restarts it
    lengths = {2, 3};
    runs_frame(RECESSIVE, lengths, frame_bits);
    for (int i = 0; i < 3; i++) bus_step(DOMINANT, i == 0, 1'b0, 1'b0);
    send_frame(frame_bits, -1, -1, "SOF while the monitor is on");
  endtask

  task automatic random_frames(input int count);
    bit frame_bits[$];
    for (int frame = 0; frame < count; frame++) begin
      int length;
      int error_at;
      int clear_at;
      length = $urandom_range(MAX_FRAME_BITS, 2);
      frame_bits = {};
      frame_bits.push_back(DOMINANT);
      for (int i = 1; i < length; i++) begin
        if ($urandom_range(PER_MILLE - 1) < LONG_RUN_PER_MILLE)
          frame_bits.push_back(frame_bits[i-1]);
        else frame_bits.push_back(1'($urandom));
      end
      error_at = ($urandom_range(PER_MILLE - 1) < ERROR_PER_MILLE) ? $urandom_range(length - 1) :
          -1;
      clear_at = ($urandom_range(PER_MILLE - 1) < CLEAR_PER_MILLE) ? $urandom_range(length - 1) :
          -1;
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) do_reset($urandom_range(3, 1));
      send_frame(frame_bits, error_at, clear_at, $sformatf("random frame %0d", frame));
    end
  endtask

  // Bad input: random steps with random SOF, last and clear (never SOF with last), and resets
  task automatic garbage(input int count);
    for (int i = 0; i < count; i++) begin
      logic sof_now;
      logic last_now;
      sof_now  = ($urandom_range(19) == 0);
      // The last CRC bit is a frame bit: never on a stuff bit
      last_now = !sof_now && !model_stuff_bit() && ($urandom_range(29) == 0);
      if ($urandom_range(PER_MILLE - 1) < 2) do_reset(1);
      bus_step(($urandom_range(2) == 0) ? 1'($urandom) : bus_bit, sof_now, last_now, $urandom_range(
               49) == 0);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cases = 0;
    errors = 0;
    stuff_bits_seen = 0;
    stuff_errors_seen = 0;
    tail_stuff_seen = 0;
    model_known = 1'b0;
    model_on = 1'b0;
    model_tail = 1'b0;
    model_run = 0;
    model_prev = RECESSIVE;
    // Random initial state: a few clocks of random input before the first reset
    step = 1'b0;
    bus_bit = 1'b1;
    sof = 1'b0;
    last = 1'b0;
    clear = 1'b0;
    rst_n = 1'b1;
    for (int i = 0; i < 3; i++) cycle(1'($urandom), 1'($urandom), 1'b0, 1'b0, 1'b0, 1'b0);
    do_reset(2);
    check(stuff_bit === 1'b0, "o_stuff_bit after reset");
    directed();
    // Reset in operation in the middle of a long run, then a frame
    begin
      bit frame_bits[$];
      int lengths[$];
      lengths = {4, 3};
      runs_frame(DOMINANT, lengths, frame_bits);
      bus_step(DOMINANT, 1'b1, 1'b0, 1'b0);
      for (int i = 0; i < 3; i++) bus_step(DOMINANT, 1'b0, 1'b0, 1'b0);
      do_reset(1);
      bus_step(DOMINANT, 1'b0, 1'b0, 1'b0);
      check(seen_stuff_bit === 1'b0 && seen_next_stuff === 1'b0,
            "no stuffing after reset in operation");
      send_frame(frame_bits, -1, -1, "frame after reset in operation");
    end
    random_frames(RANDOM_FRAMES);
    garbage(GARBAGE_STEPS);
    $display("FIGURE tb_bsp_stuff stuff_bits_checked=%0d stuff_errors_checked=%0d",
             stuff_bits_seen, stuff_errors_seen);
    $display("FIGURE tb_bsp_stuff stuff_bits_after_last_crc_bit=%0d", tail_stuff_seen);
    check(stuff_bits_seen > 0 && stuff_errors_seen > 0 && tail_stuff_seen > 0,
          "every stuff case was reached");
    $display("RESULT tb_bsp_stuff cases=%0d errors=%0d", cases, errors);
    $finish;
  end

endmodule
