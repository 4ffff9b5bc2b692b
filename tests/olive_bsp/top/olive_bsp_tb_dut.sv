// olive_bsp_top wired to the bench's pin interface.
`timescale 1ns / 1ps
module olive_bsp_tb_dut (
    olive_bsp_tb_if pins
);
  olive_bsp_top dut (
      .i_clk(pins.i_clk),
      .i_rst_n(pins.rst_n),
      .i_sample_point(pins.sample_point),
      .i_sampled_bit(pins.sampled_bit),
      .i_bit_error(pins.bit_error),
      .i_tx_point(pins.tx_point),
      .o_tx_bit(pins.tx_bit),
      .o_tx_enable(pins.tx_enable),
      .i_listen_only(pins.listen_only),
      .i_loopback(pins.loopback),
      .i_self_rx(pins.self_rx),
      .i_single_shot(pins.single_shot),
      .i_error_passive(pins.error_passive),
      .i_bus_off(pins.bus_off),
      .i_tx_valid(pins.tx_valid),
      .o_tx_ready(pins.tx_ready),
      .i_tx_frame(pins.tx_frame),
      .i_tx_abort(pins.tx_abort),
      .o_tx_status_valid(pins.tx_status_valid),
      .o_tx_status(pins.tx_status),
      .o_rx_valid(pins.rx_valid),
      .i_rx_ready(pins.rx_ready),
      .o_rx_frame(pins.rx_frame),
      .o_rx_overrun(pins.rx_overrun),
      .o_arb_lost_valid(pins.arb_lost_valid),
      .o_arb_lost_pos(pins.arb_lost_pos),
      .o_err_valid(pins.err_valid),
      .o_err_kind(pins.err_kind),
      .o_err_tx(pins.err_tx),
      .o_err_field(pins.err_field),
      .o_err_index(pins.err_index),
      .o_fc_valid(pins.fc_valid),
      .o_fc_kind(pins.fc_kind),
      .o_sof(pins.sof),
      .o_eof(pins.eof),
      .o_transmitting(pins.transmitting),
      .o_receiving(pins.receiving),
      .o_idle(pins.idle),
      .o_integrated(pins.integrated),
      .o_error_frame(pins.error_frame)
  );
endmodule
