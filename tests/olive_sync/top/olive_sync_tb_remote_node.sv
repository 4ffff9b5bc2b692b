// Behavioral remote CAN node: its own oscillator with an offset in ppm; bit timing with hard sync
// and resync, the phase error counted in whole quanta as ISO 11898-1 does, a correction within
// SJW restarting the bit at the edge and a larger one moving it by SJW quanta, and the transmitter
// rule; the shared data-link engine sends, arbitrates, acknowledges and receives.
`timescale 1ns / 1ps
module olive_sync_tb_remote_node
  import olive_sync_tb_can_pkg::*;
#(
    parameter string NAME = "remote",
    parameter int PRESCALER = olive_sync_pkg::DEFAULT_PRESCALER,
    parameter int PROP_SEG = olive_sync_pkg::DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = olive_sync_pkg::DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = olive_sync_pkg::DEFAULT_PHASE_SEG2,
    parameter int SJW = olive_sync_pkg::DEFAULT_SJW,
    parameter real CLOCK_NS = 25.0
) (
    input  logic i_rxd,
    output logic o_txd
);

  localparam real PPM = 1.0e-6;
  localparam int SYNC_SEG_TQ = 1;
  // Resolution of the random start phase of the oscillator
  localparam int PHASE_STEPS = 1000;

  can_node_engine engine;

  // Timing in use, in quanta and clocks of this node's oscillator
  int prescaler;
  int prop_seg;
  int phase_seg1;
  int phase_seg2;
  int sjw;

  // Oscillator: clock n is at clock_origin + n x clock_period
  real ppm_offset;
  realtime clock_period;
  realtime clock_origin;
  longint clock_count;
  bit period_change;
  bit reset_request;
  // A paused node is off the bus: its clock stops and its TXD stays recessive
  bit paused;

  // Bit position state
  int position;
  int lengthen_tq;
  int shorten_tq;
  bit sampled;
  bit synced;
  bit prev_sample;
  logic rx_prev;

  // Statistics
  int hard_syncs;
  int resyncs;
  int limited_resyncs;
  int ignored_edges;

  task automatic set_ppm(input real offset_ppm);
    ppm_offset = offset_ppm;
    period_change = 1'b1;
  endtask

  task automatic set_timing(input int new_prescaler, input int new_prop_seg,
                            input int new_phase_seg1, input int new_phase_seg2, input int new_sjw);
    prescaler = new_prescaler;
    prop_seg = new_prop_seg;
    phase_seg1 = new_phase_seg1;
    phase_seg2 = new_phase_seg2;
    sjw = new_sjw;
  endtask

  task automatic reset_node();
    reset_request = 1'b1;
  endtask

  // Takes the node off the bus from its next clock on
  task automatic pause_node();
    paused = 1'b1;
  endtask

  // Puts the node back as after power-up: reset, nothing queued, no flag requested, a new random
  // clock phase; it integrates on the bus again before it takes part
  task automatic resume_node();
    apply_reset();
    engine.tx_queue.delete();
    engine.request_armed = 1'b0;
    paused = 1'b0;
  endtask

  // Error and overload traffic: an active error flag (overload = 0) or an overload flag replaces
  // the bit after sample bit_index of state where. In ST_FRAME the samples count the stuffed bits
  // after SOF; in ST_EOF the EOF bits, the ACK delimiter counting 0; in ST_INTERMISSION the
  // intermission bits, the last EOF or delimiter bit counting 0. Other nodes answer with their
  // own flags, which superpose; every flag is followed by an 8-bit delimiter.
  task automatic request_flag(input link_state_e where, input int bit_index, input bit overload);
    engine.request_flag(where, bit_index, overload);
  endtask

  function automatic int bit_quanta();
    return SYNC_SEG_TQ + prop_seg + phase_seg1 + lengthen_tq + phase_seg2 - shorten_tq;
  endfunction

  function automatic int sample_position();
    return (SYNC_SEG_TQ + prop_seg + phase_seg1 + lengthen_tq) * prescaler;
  endfunction

  function automatic int last_position();
    return bit_quanta() * prescaler - 1;
  endfunction

  function automatic void start_bit();
    position = 0;
    lengthen_tq = 0;
    shorten_tq = 0;
    sampled = 1'b0;
  endfunction

  // One clock of this node: position, synchronization on an edge, transmit point, sample point
  function automatic void tick();
    logic rx;
    bit   edge_now;
    bit   transmit_point;
    int   phase_tq;
    rx = i_rxd;
    edge_now = (rx_prev == REC) && (rx == DOM);
    rx_prev = rx;
    transmit_point = 1'b0;
    if (position >= last_position()) begin
      start_bit();
      transmit_point = 1'b1;
    end else begin
      position++;
    end
    if (edge_now) begin
      if (engine.hard_sync_allowed()) begin
        // Hard sync: this clock becomes the first of SYNC_SEG; a bit already sampled ends here
        if (sampled) transmit_point = 1'b1;
        start_bit();
        synced = 1'b1;
        hard_syncs++;
      end else if ((prev_sample == REC) && !synced) begin
        if (!sampled) begin
          phase_tq = position / prescaler;
          if (phase_tq == 0) begin
            // Edge inside SYNC_SEG: no phase error
          end else if (o_txd == DOM) begin
            ignored_edges++;
          end else if (phase_tq <= sjw) begin
            position = 0;
            synced   = 1'b1;
            resyncs++;
          end else begin
            lengthen_tq = sjw;
            synced = 1'b1;
            resyncs++;
            limited_resyncs++;
          end
        end else begin
          phase_tq = position / prescaler - bit_quanta();
          if (-phase_tq <= sjw) begin
            start_bit();
            transmit_point = 1'b1;
          end else begin
            shorten_tq = sjw;
            limited_resyncs++;
          end
          synced = 1'b1;
          resyncs++;
        end
      end
    end
    if (transmit_point) o_txd = engine.next_bit;
    if (!sampled && (position == sample_position())) begin
      sampled = 1'b1;
      synced = 1'b0;
      prev_sample = rx;
      engine.on_sample(rx);
    end
  endfunction

  function automatic void apply_reset();
    engine.reset();
    o_txd = REC;
    start_bit();
    synced = 1'b0;
    prev_sample = REC;
    reset_request = 1'b0;
  endfunction

  initial begin
    engine = new(NAME);
    set_timing(PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW);
    ppm_offset = 0.0;
    period_change = 1'b0;
    paused = 1'b0;
    clock_period = CLOCK_NS;
    hard_syncs = 0;
    resyncs = 0;
    limited_resyncs = 0;
    ignored_edges = 0;
    rx_prev = REC;
    apply_reset();
    // Random phase of this oscillator against every other clock
    clock_origin = $realtime + CLOCK_NS * real'($urandom_range(PHASE_STEPS - 1, 0)) / PHASE_STEPS;
    clock_count  = 0;
    forever begin
      realtime next_edge;
      next_edge = clock_origin + real'(clock_count) * clock_period;
      if (next_edge > $realtime) #(next_edge - $realtime);
      clock_count++;
      if (paused) begin
        apply_reset();
        wait (!paused);
        clock_origin = $realtime +
            CLOCK_NS * real'($urandom_range(PHASE_STEPS - 1, 0)) / PHASE_STEPS;
        clock_count = 0;
        continue;
      end
      if (period_change) begin
        clock_period  = CLOCK_NS / (1.0 + ppm_offset * PPM);
        clock_origin  = $realtime;
        clock_count   = 1;
        period_change = 1'b0;
      end
      if (reset_request) apply_reset();
      else tick();
    end
  end

  // Assertions
  always @(o_txd) begin
    a_txd_known :
    assert (!$isunknown(o_txd))
    else $error("remote node TXD unknown");
  end

endmodule
