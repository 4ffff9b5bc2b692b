// olive_bsp top: the CAN bit-stream processor on a bit-timing engine's bit interface. Wiring of
// the stuff monitor, CRC register, protocol FSM and the transmit and receive paths, and the
// cross-unit assertions.
module olive_bsp_top
  import olive_bsp_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Bit interface of the bit-timing engine
    input  logic                       i_sample_point,
    input  logic                       i_sampled_bit,
    input  logic                       i_bit_error,
    input  logic                       i_tx_point,
    output logic                       o_tx_bit,
    output logic                       o_tx_enable,
    // Modes and the error counters' state
    input  logic                       i_listen_only,
    input  logic                       i_loopback,
    input  logic                       i_self_rx,
    input  logic                       i_single_shot,
    input  logic                       i_error_passive,
    input  logic                       i_bus_off,
    // Host transmit
    input  logic                       i_tx_valid,
    output logic                       o_tx_ready,
    input  frame_t                     i_tx_frame,
    input  logic                       i_tx_abort,
    output logic                       o_tx_status_valid,
    output tx_status_e                 o_tx_status,
    // Host receive
    output logic                       o_rx_valid,
    input  logic                       i_rx_ready,
    output frame_t                     o_rx_frame,
    output logic                       o_rx_overrun,
    // Captures, events, strobes and levels
    output logic                       o_arb_lost_valid,
    output logic       [ARB_POS_W-1:0] o_arb_lost_pos,
    output logic                       o_err_valid,
    output err_kind_e                  o_err_kind,
    output logic                       o_err_tx,
    output field_e                     o_err_field,
    output logic       [  INDEX_W-1:0] o_err_index,
    output logic                       o_fc_valid,
    output fc_kind_e                   o_fc_kind,
    output logic                       o_sof,
    output logic                       o_eof,
    output logic                       o_transmitting,
    output logic                       o_receiving,
    output logic                       o_idle,
    output logic                       o_integrated,
    output logic                       o_error_frame
);

  logic                 stuff_bit;
  logic                 stuff_error;
  logic                 next_stuff;
  logic                 stuff_value;
  logic   [  CRC_W-1:0] crc_value;
  logic                 crc_next_msb;
  logic                 crc_zero;
  logic                 tx_pending;
  logic                 tx_field_bit;
  logic                 frame_sof;
  logic                 stuff_last;
  logic                 frame_clear;
  logic                 crc_shift;
  field_e               next_field;
  logic   [INDEX_W-1:0] next_index;
  field_e               field;
  logic   [INDEX_W-1:0] index;
  logic                 rx_store;
  logic                 rx_deliver;
  logic                 tx_start;
  logic                 tx_done;
  logic                 tx_lost;
  logic                 tx_error;

  olive_bsp_stuff u_stuff (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (i_sample_point),
      .i_bit        (i_sampled_bit),
      .i_sof        (frame_sof),
      .i_last       (stuff_last),
      .i_clear      (frame_clear),
      .o_stuff_bit  (stuff_bit),
      .o_stuff_error(stuff_error),
      .o_next_stuff (next_stuff),
      .o_stuff_value(stuff_value)
  );

  olive_bsp_crc u_crc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_step    (i_sample_point),
      .i_bit     (i_sampled_bit),
      .i_sof     (frame_sof),
      .i_shift   (crc_shift),
      .o_crc     (crc_value),
      .o_next_msb(crc_next_msb),
      .o_zero    (crc_zero)
  );

  olive_bsp_proto u_proto (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sample_point  (i_sample_point),
      .i_sampled_bit   (i_sampled_bit),
      .i_listen_only   (i_listen_only),
      .i_loopback      (i_loopback),
      .i_self_rx       (i_self_rx),
      .i_error_passive (i_error_passive),
      .i_bus_off       (i_bus_off),
      .i_stuff_bit     (stuff_bit),
      .i_stuff_error   (stuff_error),
      .i_next_stuff    (next_stuff),
      .i_stuff_value   (stuff_value),
      .i_crc_next_msb  (crc_next_msb),
      .i_crc_zero      (crc_zero),
      .i_tx_pending    (tx_pending),
      .i_tx_field_bit  (tx_field_bit),
      .o_tx_bit        (o_tx_bit),
      .o_tx_enable     (o_tx_enable),
      .o_frame_sof     (frame_sof),
      .o_stuff_last    (stuff_last),
      .o_frame_clear   (frame_clear),
      .o_crc_shift     (crc_shift),
      .o_next_field    (next_field),
      .o_next_index    (next_index),
      .o_field         (field),
      .o_index         (index),
      .o_rx_store      (rx_store),
      .o_rx_deliver    (rx_deliver),
      .o_tx_start      (tx_start),
      .o_tx_done       (tx_done),
      .o_tx_lost       (tx_lost),
      .o_tx_error      (tx_error),
      .o_sof           (o_sof),
      .o_eof           (o_eof),
      .o_arb_lost_valid(o_arb_lost_valid),
      .o_arb_lost_pos  (o_arb_lost_pos),
      .o_err_valid     (o_err_valid),
      .o_err_kind      (o_err_kind),
      .o_err_tx        (o_err_tx),
      .o_err_field     (o_err_field),
      .o_err_index     (o_err_index),
      .o_fc_valid      (o_fc_valid),
      .o_fc_kind       (o_fc_kind),
      .o_transmitting  (o_transmitting),
      .o_receiving     (o_receiving),
      .o_idle          (o_idle),
      .o_integrated    (o_integrated),
      .o_error_frame   (o_error_frame)
  );

  olive_bsp_tx_frame u_tx_frame (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_single_shot    (i_single_shot),
      .i_tx_valid       (i_tx_valid),
      .o_tx_ready       (o_tx_ready),
      .i_tx_frame       (i_tx_frame),
      .i_tx_abort       (i_tx_abort),
      .o_tx_status_valid(o_tx_status_valid),
      .o_tx_status      (o_tx_status),
      .o_pending        (tx_pending),
      .i_field          (next_field),
      .i_index          (next_index),
      .o_bit            (tx_field_bit),
      .i_start          (tx_start),
      .i_done           (tx_done),
      .i_lost           (tx_lost),
      .i_error          (tx_error)
  );

  olive_bsp_rx_frame u_rx_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step      (i_sample_point),
      .i_bit       (i_sampled_bit),
      .i_sof       (frame_sof),
      .i_store     (rx_store),
      .i_field     (field),
      .i_index     (index),
      .i_deliver   (rx_deliver),
      .o_rx_valid  (o_rx_valid),
      .i_rx_ready  (i_rx_ready),
      .o_rx_frame  (o_rx_frame),
      .o_rx_overrun(o_rx_overrun)
  );

  // Cross-unit assertions
`ifndef SYNTHESIS
  // The checks start with the first reset: before it the state is whatever power-up left
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on <= 1'b1;
    end
  end

  localparam int OUTSTANDING_W = 2;
  localparam int TX_QUEUE_DEPTH = 2;

  logic                     tx_point_seen_r;
  logic [              2:0] sent_run_r;
  logic                     sent_last_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic                     sent_in_region;
  logic                     next_bit_changed;
  logic                     next_bit_r;
  logic                     next_enable_r;
  logic                     step_or_reset_r;

  // Checker history without reset: the clock before, including a reset clock
  always_ff @(posedge i_clk) begin
    next_bit_r <= o_tx_bit;
    next_enable_r <= o_tx_enable;
    step_or_reset_r <= i_sample_point || !i_rst_n;
  end
  assign next_bit_changed = (o_tx_bit != next_bit_r) || (o_tx_enable != next_enable_r);

  // The bits this node drives in the stuffed region, including the stuff bit after the CRC
  assign sent_in_region = o_tx_enable && o_transmitting &&
      (((field >= FLD_SOF) && (field <= FLD_CRC)) || stuff_bit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_point_seen_r <= 1'b0;
      sent_run_r <= '0;
      sent_last_r <= RECESSIVE;
      outstanding_r <= '0;
    end else begin
      if (i_tx_point) begin
        tx_point_seen_r <= 1'b1;
      end
      if (i_sample_point) begin
        if (!sent_in_region) begin
          sent_run_r <= '0;
        end else if ((sent_run_r != '0) && (o_tx_bit == sent_last_r)) begin
          sent_run_r <= sent_run_r + 1'b1;
        end else begin
          sent_run_r <= 3'd1;
        end
        sent_last_r <= o_tx_bit;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(i_tx_valid && o_tx_ready) -
          OUTSTANDING_W'(o_tx_status_valid);
    end
  end

  // The next bit is stable from the clock after the sample point to the end of the next step
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) next_bit_changed |-> step_or_reset_r)
  else $error("next bit changed outside a sample-point clock");
  // The transmit point never falls in the step clock (bit contract)
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(i_tx_point && i_sample_point))
  else $error("transmit point in the sample-point clock");
  // The stuff rule on the bits sent: never six equal bits in the stuffed region
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) sent_run_r <= 3'(STUFF_WIDTH))
  else $error("six equal bits sent in the stuffed region");
  // The engine's bit error agrees with what was sent and sampled
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_bit_error && tx_point_seen_r) |->
      (i_sample_point && o_tx_enable && (o_tx_bit != i_sampled_bit)))
  else $error("engine bit error without a difference between sent and sampled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_sample_point && tx_point_seen_r && o_tx_enable && (o_tx_bit != i_sampled_bit) &&
     !i_listen_only) |-> i_bit_error)
  else $error("sent and sampled differ without the engine's bit error");
  // One event per bit: the event strobes only follow a sample-point clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_fc_valid || o_err_valid || o_arb_lost_valid) |-> $past(
      i_sample_point
  ))
  else $error("event outside the clock after a sample point");
  // Transmit handshake: one status per accepted request, at most two outstanding
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_status_valid |-> (outstanding_r != '0))
  else $error("transmit status without a request");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    outstanding_r <= OUTSTANDING_W'(TX_QUEUE_DEPTH))
  else $error("more than two transmit requests held");
  // Receive handshake: the record holds until the host takes it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_rx_valid && !i_rx_ready) |=> (o_rx_valid && $stable(
      o_rx_frame
  )))
  else $error("received record changed or dropped before the host took it");
  // The CRC register and its zero flag agree
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) crc_zero == (crc_value == '0))
  else $error("CRC zero flag disagrees with the register");
  // Frame strobes only from a step
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (rx_deliver || tx_start || tx_done || tx_lost || tx_error) |-> i_sample_point)
  else $error("frame strobe outside a sample-point clock");
`endif

endmodule
