// Glitch at an edge: a recessive glitch within one quantum after a hard-sync or resync edge moves
// that bit's sample point by at most one quantum; glitches at least one quantum and one clock
// after an edge, or just before one, move nothing. Offsets and lengths are swept in 1 ns steps;
// the expected shift of every edge comes from the filter rule of the specification.
`timescale 1ns / 1ps
module tb_top_glitch;
  import olive_sync_pkg::*;

  localparam real CLOCK_PERIOD_NS = 25.0;
  localparam real FIRST_EDGE_NS = CLOCK_PERIOD_NS / 2.0;
  localparam int SYNC_SEG_TQ = 1;
  localparam int P = DEFAULT_PRESCALER;
  localparam int QUANTUM_NS = P * 25;
  localparam int SP_CLOCKS = (SYNC_SEG_TQ + DEFAULT_PROP_SEG + DEFAULT_PHASE_SEG1) * P;
  localparam int BIT_CLOCKS = SP_CLOCKS + DEFAULT_PHASE_SEG2 * P;
  localparam int BIT_NS = BIT_CLOCKS * 25;
  // Clocks from the first clock edge that samples an edge at the pin to the edges that show the
  // strobes (edge clock plus one) and the sample point (sample clock plus one): the synchronizer,
  // P clocks of qualification and the output flop, then SP clocks to the sample clock
  localparam int STROBE_LATENCY = SYNC_STAGES + P + 2;
  localparam int SAMPLE_LATENCY = STROBE_LATENCY + SP_CLOCKS;
  localparam int IDLE_BITS = 11;
  localparam int PAIRS = 16;
  localparam int FRAME_BITS = 1 + 2 * PAIRS;
  localparam int SHORT_FRAME_BITS = 3;
  localparam int GRID_STEP_NS = 5;
  // Resync edges alternate 8 clocks late and 8 clocks early: full corrections whatever a glitch
  // adds (at most P clocks), never a zero phase error
  localparam int RESYNC_STEP_NS = 8 * 25;
  // Glitches that must move nothing: one quantum and one clock after an edge or later, shorter
  // than a quantum, ending a quantum before the next edge; or ending at least one sample before
  // an edge
  localparam int FAR_OFFSET_MIN_NS = (P + 1) * 25;
  localparam int FAR_LENGTHS = 7;
  localparam int FAR_LENGTH_NS[FAR_LENGTHS] = '{1, 24, 25, 26, 60, 100, QUANTUM_NS - 1};
  localparam int FAR_COARSE_STEP_NS = 50;
  localparam int BEFORE_GAP_MIN_NS = 26;
  localparam int BEFORE_GAP_MAX_NS = 60;
  localparam int RESET_CLOCKS = 4;
  localparam int MODEL_LEAD_CLOCKS = 12;
  localparam int MODEL_SPAN_CLOCKS = 40;
  localparam int WATCHDOG_CLOCKS = 8_000_000;

  typedef enum int {
    GLITCH_NONE,
    GLITCH_NEAR,
    GLITCH_FAR
  } glitch_e;

  typedef struct {
    glitch_e kind;
    int offset_ns;
    int length_ns;
  } trial_t;

  typedef struct {
    realtime at;
    logic level;
  } change_t;

  // One edge under test: first sampling clock edge, expected shift, where its strobes must be
  typedef struct {
    bit hard;
    longint first_sample;
    int expected_shift;
    trial_t trial;
  } edge_record_t;

  logic clk;
  logic rst_n;
  logic can_rx;

  // The bench drives the receive pin itself; the SPI master and the bus stay idle
  olive_sync_tb_harness #(
      .NAME           ("tb_top_glitch"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .REMOTES        (1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (),
      .i_remote_txd(1'b1),
      .o_remote_rxd(),
      .o_bus_line  ()
  );

  int errors;
  int cases;

  function automatic void fail(input string what);
    errors++;
    $display("ERROR %s at %0.0f ns", what, $realtime);
  endfunction

  // Clock edge n is at FIRST_EDGE_NS + n x 25 ns; pin changes fall on whole nanoseconds
  function automatic longint edge_index(input realtime at);
    return longint'($floor((at - FIRST_EDGE_NS) / CLOCK_PERIOD_NS + 0.5));
  endfunction

  function automatic longint first_edge_after(input realtime at);
    return longint'($ceil((at - FIRST_EDGE_NS) / CLOCK_PERIOD_NS));
  endfunction

  function automatic realtime edge_time(input longint index);
    return FIRST_EDGE_NS + CLOCK_PERIOD_NS * index;
  endfunction

  // Strobes at the pins, by clock edge index
  longint sample_edges[$];
  logic sample_values[$];
  longint hard_sync_edges[$];
  longint resync_edges[$];
  bit recording;
  always @(posedge clk) begin
    if (recording && rst_n) begin
      longint now_index;
      now_index = edge_index($realtime);
      if (u_harness.sample_point) begin
        sample_edges.push_back(now_index);
        sample_values.push_back(u_harness.sampled_bit);
      end
      if (u_harness.hard_sync) hard_sync_edges.push_back(now_index);
      if (u_harness.resync) resync_edges.push_back(now_index);
    end
  end

  // The waveform of one frame at the pin
  change_t wave[$];

  function automatic logic level_at(input realtime at);
    logic level;
    level = 1'b1;
    foreach (wave[i]) begin
      if (wave[i].at > at) break;
      level = wave[i].level;
    end
    return level;
  endfunction

  // Specification filter rule on the samples at the clock edges: the level takes a new value
  // once the input has shown it on P + 1 consecutive clocks. Returns the clock edge of the first
  // of those samples for the falling edge at edge_at, as a shift from the first sample after it.
  function automatic int model_shift(input realtime edge_at);
    longint first;
    logic level;
    int count;
    first = first_edge_after(edge_at);
    level = 1'b1;
    count = 0;
    for (longint n = first - MODEL_LEAD_CLOCKS; n < first + MODEL_SPAN_CLOCKS; n++) begin
      logic sample;
      sample = level_at(edge_time(n));
      if (sample == level) begin
        count = 0;
      end else begin
        count++;
        if (count == P + 1) begin
          if (level == 1'b0) return -1000;
          if (n - P >= first) return int'(n - P - first);
          return -1000;
        end
      end
    end
    return -1000;
  endfunction

  task automatic add_change(input realtime at, input logic level);
    wave.push_back('{at: at, level: level});
  endtask

  task automatic play_wave();
    foreach (wave[i]) begin
      if (wave[i].at > $realtime) #(wave[i].at - $realtime);
      can_rx = wave[i].level;
    end
  endtask

  trial_t hard_trials[$];
  trial_t resync_trials[$];
  trial_t recessive_trials[$];
  int hard_next;
  int resync_next;
  int recessive_next;
  int max_shift_hard;
  int max_shift_resync;
  int near_trials;
  int far_trials;
  int before_trials;
  int moved_far;
  int reference_clocks;
  int frames;

  // Recessive glitch in a dominant bit that starts at edge_at
  task automatic add_dominant_bit(input realtime edge_at, input trial_t trial);
    add_change(edge_at, 1'b0);
    if (trial.kind != GLITCH_NONE) begin
      add_change(edge_at + trial.offset_ns, 1'b1);
      add_change(edge_at + trial.offset_ns + trial.length_ns, 1'b0);
    end
    add_change(edge_at + BIT_NS, 1'b1);
  endtask

  function automatic trial_t next_trial(ref trial_t trials[$], ref int next_index);
    trial_t none;
    none = '{kind: GLITCH_NONE, offset_ns: 0, length_ns: 0};
    if (next_index >= trials.size()) return none;
    next_index++;
    return trials[next_index-1];
  endfunction

  // One frame: idle, a hard-sync edge (SOF), then pairs of a recessive and a dominant bit whose
  // edges resync; every edge may carry a glitch, every recessive bit a dominant glitch
  task automatic run_frame(input bit reset_in_idle, input int frame_bits);
    edge_record_t edges[$];
    realtime start_at;
    realtime phase_ns;
    realtime edge_at;
    realtime rise_at;
    int offset_ns;
    int sample_first;
    longint frame_first;
    longint frame_last;
    wave.delete();
    sample_edges.delete();
    sample_values.delete();
    hard_sync_edges.delete();
    resync_edges.delete();
    // The edge lies a whole number of nanoseconds and a half after a clock edge
    phase_ns = real'($urandom_range(24, 0)) + 0.5;
    start_at = edge_time(edge_index($realtime) + 1);
    if (reset_in_idle) begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (RESET_CLOCKS) @(posedge clk);
      rst_n <= 1'b1;
      start_at = edge_time(edge_index($realtime) + 1);
    end
    edge_at   = start_at + IDLE_BITS * BIT_NS + phase_ns;
    offset_ns = 0;
    for (int bit_index = 0; bit_index < frame_bits; bit_index += 2) begin
      edge_record_t record;
      trial_t trial;
      if (bit_index == 0) trial = next_trial(hard_trials, hard_next);
      else trial = next_trial(resync_trials, resync_next);
      record.hard = (bit_index == 0);
      record.first_sample = first_edge_after(edge_at);
      record.trial = trial;
      add_dominant_bit(edge_at, trial);
      rise_at   = edge_at + BIT_NS;
      // Next edge: 8 clocks late, then 8 clocks early, relative to the grid of this edge
      offset_ns = (offset_ns == 0) ? RESYNC_STEP_NS : 0;
      if (bit_index + 2 < frame_bits) begin
        trial_t  recessive_trial;
        realtime next_edge;
        next_edge = start_at + IDLE_BITS * BIT_NS + phase_ns + (bit_index + 2) * BIT_NS + offset_ns;
        recessive_trial = next_trial(recessive_trials, recessive_next);
        if (recessive_trial.kind == GLITCH_FAR) begin
          add_change(rise_at + recessive_trial.offset_ns, 1'b0);
          add_change(rise_at + recessive_trial.offset_ns + recessive_trial.length_ns, 1'b1);
        end else if (recessive_trial.kind == GLITCH_NEAR) begin
          // Just before the next edge: offset_ns is the gap of recessive samples before it
          add_change(next_edge - recessive_trial.offset_ns - recessive_trial.length_ns, 1'b0);
          add_change(next_edge - recessive_trial.offset_ns, 1'b1);
        end
        edge_at = next_edge;
      end
      edges.push_back(record);
    end
    foreach (edges[i]) begin
      edges[i].expected_shift = model_shift(edge_time(edges[i].first_sample) - 1.0);
    end
    frame_first = edges[0].first_sample;
    frame_last  = edges[edges.size()-1].first_sample + BIT_CLOCKS;
    play_wave();
    #(BIT_NS * 2);
    frames++;
    check_frame(edges, frame_first, frame_last, frame_bits);
  endtask

  function automatic int count_in(input longint indices[$], input longint first, input longint last,
                                  output longint found);
    int count;
    count = 0;
    found = -1;
    foreach (indices[i]) begin
      if ((indices[i] >= first) && (indices[i] <= last)) begin
        count++;
        if (found < 0) found = indices[i];
      end
    end
    return count;
  endfunction

  function automatic void check_frame(input edge_record_t edges[$], input longint frame_first,
                                      input longint frame_last, input int frame_bits);
    longint found;
    int total_hard;
    int total_resync;
    int sample_index;
    total_hard   = count_in(hard_sync_edges, frame_first, frame_last, found);
    total_resync = count_in(resync_edges, frame_first, frame_last, found);
    cases++;
    if ((total_hard != 1) || (total_resync != edges.size() - 1)) begin
      fail($sformatf(
           "frame %0d: %0d hard syncs and %0d resyncs, expected 1 and %0d",
           frames,
           total_hard,
           total_resync,
           edges.size() - 1
           ));
    end
    foreach (edges[i]) begin
      longint first;
      longint strobe_at;
      longint sample_at;
      int strobes;
      int samples;
      int measured;
      int expected;
      string what;
      first = edges[i].first_sample;
      expected = edges[i].expected_shift;
      what = $sformatf(
          "frame %0d %s edge %0d (%s offset %0d ns length %0d ns)",
          frames,
          edges[i].hard ? "hard-sync" : "resync",
          i,
          edges[i].trial.kind.name(),
          edges[i].trial.offset_ns,
          edges[i].trial.length_ns
      );
      cases++;
      if ((expected < 0) || (expected > P + 1)) begin
        fail($sformatf("%s: filter model gives no edge (%0d)", what, expected));
        continue;
      end
      if ((edges[i].trial.kind != GLITCH_NEAR) && (expected != 0)) begin
        fail($sformatf("%s: filter model moves a clean edge by %0d clocks", what, expected));
      end
      strobes = edges[i].hard ? count_in(hard_sync_edges, first, first + BIT_CLOCKS / 2, strobe_at)
          : count_in(resync_edges, first, first + BIT_CLOCKS / 2, strobe_at);
      if ((strobes != 1) || (strobe_at != first + STROBE_LATENCY + expected)) begin
        fail($sformatf(
             "%s: %0d strobes, at %0d clocks after the first sample, expected %0d",
             what,
             strobes,
             strobe_at - first,
             STROBE_LATENCY + expected
             ));
      end
      samples = count_in(sample_edges, first + SP_CLOCKS / 2, first + SP_CLOCKS + BIT_CLOCKS / 4,
                         sample_at);
      if (samples != 1) begin
        fail($sformatf("%s: %0d sample points in the bit", what, samples));
        continue;
      end
      measured = int'(sample_at - first) - SAMPLE_LATENCY;
      if (measured != expected) begin
        fail(
            $sformatf(
            "%s: sample point moved %0d clocks, the filter rule gives %0d", what, measured, expected
            ));
      end
      if (edges[i].trial.kind == GLITCH_NEAR) begin
        near_trials++;
        if (edges[i].hard && (measured > max_shift_hard)) max_shift_hard = measured;
        if (!edges[i].hard && (measured > max_shift_resync)) max_shift_resync = measured;
        if (measured > P) begin
          fail($sformatf("%s: sample point moved %0d clocks, more than one quantum", what, measured
               ));
        end
      end else begin
        if (edges[i].trial.kind == GLITCH_FAR) far_trials++;
        if (measured != 0) begin
          moved_far++;
          fail($sformatf("%s: a glitch far from the edge moved the sample point", what));
        end
      end
    end
    // Sampled values from the SOF on: dominant, then recessive and dominant in turn
    sample_index = -1;
    foreach (sample_edges[i]) begin
      if ((sample_index < 0) && (sample_edges[i] > edges[0].first_sample)) sample_index = i;
    end
    for (int bit_index = 0; bit_index < frame_bits + 1; bit_index++) begin
      logic expected_value;
      expected_value = ((bit_index % 2) == 0) && (bit_index < frame_bits) ? 1'b0 : 1'b1;
      cases++;
      if ((sample_index < 0) || (sample_index + bit_index >= sample_values.size())) begin
        fail($sformatf("frame %0d: bit %0d not sampled", frames, bit_index));
        break;
      end
      if (sample_values[sample_index+bit_index] !== expected_value) begin
        fail($sformatf(
             "frame %0d: bit %0d sampled %b, expected %b",
             frames,
             bit_index,
             sample_values[sample_index+bit_index],
             expected_value
             ));
      end
    end
  endfunction

  // Offsets in 1 ns steps with lengths in one-clock steps, and the reverse, within one quantum
  function automatic void build_near(ref trial_t trials[$]);
    for (int offset = 1; offset < QUANTUM_NS; offset++) begin
      for (int length = 25; offset + length <= QUANTUM_NS; length += 25) begin
        trials.push_back('{kind: GLITCH_NEAR, offset_ns: offset, length_ns: length});
      end
    end
    for (int offset = 1; offset < QUANTUM_NS; offset += 25) begin
      for (int length = 1; offset + length <= QUANTUM_NS; length++) begin
        trials.push_back('{kind: GLITCH_NEAR, offset_ns: offset, length_ns: length});
      end
    end
  endfunction

  // The whole triangle of offset and length within one quantum on a coarser grid
  function automatic void build_near_grid(ref trial_t trials[$]);
    for (int offset = 2; offset < QUANTUM_NS; offset += GRID_STEP_NS) begin
      for (int length = 3; offset + length <= QUANTUM_NS; length += GRID_STEP_NS) begin
        trials.push_back('{kind: GLITCH_NEAR, offset_ns: offset, length_ns: length});
      end
    end
  endfunction

  // Recessive glitches inside a dominant bit, from one quantum and one clock after its edge: 1 ns
  // steps over the first clock, then coarse steps across the bit and its sample point
  function automatic void build_far(ref trial_t trials[$]);
    foreach (FAR_LENGTH_NS[j]) begin
      for (int offset = FAR_OFFSET_MIN_NS; offset < FAR_OFFSET_MIN_NS + 25; offset++) begin
        trials.push_back('{kind: GLITCH_FAR, offset_ns: offset, length_ns: FAR_LENGTH_NS[j]});
      end
      for (
          int offset = FAR_OFFSET_MIN_NS + 25;
          offset + FAR_LENGTH_NS[j] <= BIT_NS - QUANTUM_NS;
          offset += FAR_COARSE_STEP_NS + j
      ) begin
        trials.push_back('{kind: GLITCH_FAR, offset_ns: offset, length_ns: FAR_LENGTH_NS[j]});
      end
    end
  endfunction

  // Dominant glitches in recessive bits: far after the rising edge, or just before the next
  // falling edge with at least one recessive sample between (kind NEAR, offset = gap)
  function automatic void build_recessive(ref trial_t trials[$]);
    foreach (FAR_LENGTH_NS[j]) begin
      for (int offset = FAR_OFFSET_MIN_NS; offset < FAR_OFFSET_MIN_NS + 25; offset++) begin
        trials.push_back('{kind: GLITCH_FAR, offset_ns: offset, length_ns: FAR_LENGTH_NS[j]});
      end
      for (int gap = BEFORE_GAP_MIN_NS; gap <= BEFORE_GAP_MAX_NS; gap++) begin
        trials.push_back('{kind: GLITCH_NEAR, offset_ns: gap, length_ns: FAR_LENGTH_NS[j]});
      end
      for (
          int offset = FAR_OFFSET_MIN_NS + 25;
          offset + FAR_LENGTH_NS[j] <= 1600;
          offset += FAR_COARSE_STEP_NS + j
      ) begin
        trials.push_back('{kind: GLITCH_FAR, offset_ns: offset, length_ns: FAR_LENGTH_NS[j]});
      end
    end
  endfunction

  // Interleaves a few clean edges so that every frame has references
  function automatic void shuffle(ref trial_t trials[$]);
    for (int i = trials.size() - 1; i > 0; i--) begin
      int j;
      trial_t swap;
      j = $urandom_range(i, 0);
      swap = trials[i];
      trials[i] = trials[j];
      trials[j] = swap;
    end
  endfunction

  int seed;

  initial begin
    trial_t far[$];
    int reset_frame;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    frames = 0;
    max_shift_hard = 0;
    max_shift_resync = 0;
    near_trials = 0;
    far_trials = 0;
    before_trials = 0;
    moved_far = 0;
    hard_next = 0;
    resync_next = 0;
    recessive_next = 0;
    recording = 1'b0;
    rst_n = 1'b0;
    can_rx = 1'b1;
    build_near(hard_trials);
    build_near(resync_trials);
    build_near_grid(resync_trials);
    build_far(far);
    foreach (far[i]) resync_trials.push_back(far[i]);
    // Hard-sync edges also carry some of the far glitches
    for (int i = 0; i < far.size(); i += 8) hard_trials.push_back(far[i]);
    build_recessive(recessive_trials);
    shuffle(hard_trials);
    shuffle(resync_trials);
    shuffle(recessive_trials);
    foreach (recessive_trials[i]) if (recessive_trials[i].kind == GLITCH_NEAR) before_trials++;
    reset_frame = $urandom_range(hard_trials.size() / 2, 1);
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    recording = 1'b1;
    while ((hard_next < hard_trials.size()) || (resync_next < resync_trials.size())
           || (recessive_next < recessive_trials.size())) begin
      run_frame(frames == reset_frame,
                ((resync_next < resync_trials.size()) || (recessive_next < recessive_trials.size()))
                ? FRAME_BITS : SHORT_FRAME_BITS);
    end
    $write("FIGURE tb_top_glitch max_sample_point_shift=%0d clocks (%0d ns) bound<=%0d clocks ",
           (max_shift_hard > max_shift_resync) ? max_shift_hard : max_shift_resync,
           25 * ((max_shift_hard > max_shift_resync) ? max_shift_hard : max_shift_resync), P);
    $write("(one quantum, %0d ns) after_hard_sync=%0d after_resync=%0d clocks ", QUANTUM_NS,
           max_shift_hard, max_shift_resync);
    $display("near_glitches=%0d far_glitches=%0d before_edge=%0d moved_by_far=%0d frames=%0d",
             near_trials, far_trials, before_trials, moved_far, frames);
    $display("RESULT tb_top_glitch cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_glitch failed");
  end

  // Assertions
  a_no_bit_error :
  assert property (@(posedge clk) disable iff (!rst_n) !u_harness.bit_error)
  else $error("o_bit_error without transmission");

  a_can_tx_recessive :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.can_tx)
  else $error("o_can_tx dominant without transmission");

  a_sync_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_harness.hard_sync && u_harness.resync))
  else $error("o_hard_sync and o_resync together");

endmodule
