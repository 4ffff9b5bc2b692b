// Cover points of the SPI slave: each drop rule, CRC-protected writes and reads, a full-length
// write, a read that wraps the address, and a frame already running when reset ends.
module olive_sync_cover_spi_slave #(
    parameter int MAX_BYTES = 8
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_cs_n,
    input logic       i_sclk_rise,
    input logic       i_armed,
    input logic       i_frame_end,
    input logic [2:0] i_bit_cnt,
    input logic [3:0] i_data_cnt,
    input logic       i_crc_mode,
    input logic       i_cmd_write,
    input logic       i_frame_drop,
    input logic       i_frame_crc_error,
    input logic       i_load_byte,
    input logic [6:0] i_rd_addr,
    input logic       i_wr_apply,
    input logic [3:0] i_wr_count
);

  logic end_whole_bytes;

  assign end_whole_bytes = i_frame_end && (i_bit_cnt == 3'd0);

  // Drop rules: cut inside a byte, no data byte, more data bytes than the limit
  c_spi_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_end && (i_bit_cnt != 3'd0));

  c_spi_no_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) end_whole_bytes && (i_data_cnt == 4'd0));

  c_spi_too_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      end_whole_bytes && !i_crc_mode && (i_data_cnt > 4'(MAX_BYTES)));

  c_spi_max_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_apply && (i_wr_count == 4'(MAX_BYTES)));

  // CRC format: a write with a bad CRC, a good write, a good read, a length drop
  c_spi_crc_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_end && i_frame_crc_error);

  c_spi_crc_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_end && i_crc_mode && i_cmd_write && !i_frame_drop && !i_frame_crc_error);

  c_spi_crc_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_end && i_crc_mode && !i_cmd_write && !i_frame_drop);

  c_spi_crc_length_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      end_whole_bytes && i_crc_mode && (i_data_cnt != 4'd0) && i_frame_drop);

  // A byte fetched from 0x7F: the next one comes from 0x00
  c_spi_address_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load_byte && (i_rd_addr == 7'h7F));

  // SCLK running in a selected frame that began before reset ended: ignored
  c_spi_frame_over_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_armed && !i_cs_n && i_sclk_rise);

endmodule

bind olive_sync_spi_slave olive_sync_cover_spi_slave #(
    .MAX_BYTES(MAX_BYTES)
) u_cover_spi_slave (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cs_n(i_cs_n),
    .i_sclk_rise(sclk_rise),
    .i_armed(armed_r),
    .i_frame_end(frame_end),
    .i_bit_cnt(bit_cnt_r),
    .i_data_cnt(data_cnt_r),
    .i_crc_mode(crc_mode_r),
    .i_cmd_write(cmd_write_r),
    .i_frame_drop(frame_drop),
    .i_frame_crc_error(frame_crc_error),
    .i_load_byte(load_byte),
    .i_rd_addr(rd_addr),
    .i_wr_apply(o_wr_apply),
    .i_wr_count(o_wr_count)
);
