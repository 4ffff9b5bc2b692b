// Pins of olive_bsp_top as the top bench drives and samples them, one clock domain.
`timescale 1ns / 1ps
interface olive_bsp_tb_if (
    input logic i_clk
);
  import olive_bsp_pkg::*;

  logic rst_n;
  logic sample_point;
  logic sampled_bit;
  logic bit_error;
  logic tx_point;
  logic tx_bit;
  logic tx_enable;
  logic listen_only;
  logic loopback;
  logic self_rx;
  logic single_shot;
  logic error_passive;
  logic bus_off;
  logic tx_valid;
  logic tx_ready;
  frame_t tx_frame;
  logic tx_abort;
  logic tx_status_valid;
  logic [1:0] tx_status;
  logic rx_valid;
  logic rx_ready;
  frame_t rx_frame;
  logic rx_overrun;
  logic arb_lost_valid;
  logic [ARB_POS_W-1:0] arb_lost_pos;
  logic err_valid;
  logic [2:0] err_kind;
  logic err_tx;
  logic [4:0] err_field;
  logic [INDEX_W-1:0] err_index;
  logic fc_valid;
  logic [2:0] fc_kind;
  logic sof;
  logic eof;
  logic transmitting;
  logic receiving;
  logic idle;
  logic integrated;
  logic error_frame;
endinterface
