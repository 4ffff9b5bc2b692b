// SPI slave, mode 0, MSB first, on pins already synchronized to i_clk: frame and bit counting,
// staging of write frames for one atomic apply after CS_n rises, the frame drop rules, the
// shift-out of read data with the counter snapshot strobe, and the optional CRC-8 frame format.
module olive_sync_spi_slave
  import olive_sync_pkg::*;
#(
    parameter int MAX_BYTES = DEFAULT_SPI_MAX_BYTES
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_sclk,
    input  logic                                  i_cs_n,
    input  logic                                  i_mosi,
    input  logic [                    DATA_W-1:0] i_rd_data,
    input  logic                                  i_crc_enable,
    output logic                                  o_miso,
    output logic                                  o_miso_oe,
    output logic [                    ADDR_W-1:0] o_rd_addr,
    output logic                                  o_rd_snapshot,
    output logic                                  o_wr_apply,
    output logic [                    ADDR_W-1:0] o_wr_addr,
    output logic [                           3:0] o_wr_count,
    output logic [DATA_W*SPI_MAX_BYTES_LIMIT-1:0] o_wr_data,
    output logic                                  o_drop,
    output logic                                  o_crc_error,
    output logic                                  o_busy
);

  if ((MAX_BYTES < 1) || (MAX_BYTES > SPI_MAX_BYTES_LIMIT)) begin : g_bad_max_bytes
    $error("olive_sync_spi_slave: MAX_BYTES out of range");
  end

  // Bit position within a byte; a byte completes on the rise that samples its last bit
  localparam int BIT_CNT_W = $clog2(DATA_W);
  localparam logic [BIT_CNT_W-1:0] BIT_CNT_ZERO = '0;
  localparam logic [BIT_CNT_W-1:0] BIT_CNT_STEP = BIT_CNT_W'(1);
  localparam logic [BIT_CNT_W-1:0] BIT_CNT_LAST = BIT_CNT_W'(DATA_W - 1);

  // Count of the bytes after the command, saturating one above the largest legal count so that an
  // over-long frame stays visible: MAX_BYTES data bytes, plus LEN and the CRC byte of a CRC-format
  // write frame (a CRC-format read frame has LEN and MAX_BYTES don't-care bytes at most)
  localparam int COUNT_W = 4;
  localparam logic [COUNT_W-1:0] COUNT_ZERO = '0;
  localparam logic [COUNT_W-1:0] COUNT_STEP = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(MAX_BYTES);
  localparam logic [COUNT_W-1:0] COUNT_SAT = COUNT_W'(MAX_BYTES + 1);
  localparam logic [COUNT_W-1:0] COUNT_CRC_SAT = COUNT_W'(MAX_BYTES + 3);
  // In a CRC-format write frame LEN comes before the data and the CRC byte after them
  localparam logic [COUNT_W-1:0] CRC_WR_DATA_FIRST = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] CRC_WR_EXTRA = COUNT_W'(2);

  // Read length of the CRC format, compared with the byte index one bit wider than the byte
  localparam int LEN_W = DATA_W + 1;
  localparam logic [DATA_W-1:0] LEN_ZERO = '0;
  localparam logic [DATA_W-1:0] LEN_MAX = DATA_W'(MAX_BYTES);
  localparam logic [LEN_W-1:0] LEN_STEP = LEN_W'(1);
  localparam logic [DATA_W-1:0] CRC_GOOD = '0;
  localparam logic [DATA_W-1:0] BYTE_ZERO = '0;

  // After reset the CS_n synchronizer shows its reset level for SYNC_STAGES clocks; only a high
  // level seen after that is the pin's own, so arming waits for it
  localparam int ARM_CNT_W = $clog2(SYNC_STAGES + 1);
  localparam logic [ARM_CNT_W-1:0] ARM_CNT_ZERO = '0;
  localparam logic [ARM_CNT_W-1:0] ARM_CNT_STEP = ARM_CNT_W'(1);
  localparam logic [ARM_CNT_W-1:0] ARM_CNT_DONE = ARM_CNT_W'(SYNC_STAGES);

  localparam int WR_DATA_W = DATA_W * SPI_MAX_BYTES_LIMIT;
  localparam logic [ADDR_W-1:0] ADDR_STEP = ADDR_W'(1);

  // Edge detection of the synchronized pins
  logic                 sclk_prev_r;
  logic                 cs_n_prev_r;
  logic                 sclk_rise;
  logic                 cs_fall;
  logic                 cs_rise;

  // Arming after reset and the frame in progress
  logic [ARM_CNT_W-1:0] arm_cnt_r;
  logic [ARM_CNT_W-1:0] arm_cnt_nxt;
  logic                 armed_r;
  logic                 armed_nxt;
  logic                 frame_r;
  logic                 frame_nxt;
  logic                 frame_start;
  logic                 frame_end;

  // Receive framing
  logic                 bit_sample;
  logic                 byte_done;
  logic                 cmd_byte_done;
  logic                 data_byte_done;
  logic [   DATA_W-1:0] rx_byte;
  logic [BIT_CNT_W-1:0] bit_cnt_r;
  logic [BIT_CNT_W-1:0] bit_cnt_nxt;
  logic [   DATA_W-2:0] rx_shift_r;
  logic [   DATA_W-2:0] rx_shift_nxt;
  logic [  COUNT_W-1:0] data_cnt_r;
  logic [  COUNT_W-1:0] data_cnt_nxt;
  logic                 cmd_done_r;
  logic                 cmd_done_nxt;
  logic                 cmd_write_r;
  logic                 cmd_write_nxt;
  logic [   ADDR_W-1:0] cmd_addr_r;
  logic [   ADDR_W-1:0] cmd_addr_nxt;
  logic [WR_DATA_W-1:0] wr_data_r;
  logic [WR_DATA_W-1:0] wr_data_nxt;
  logic [  COUNT_W-1:0] count_sat;
  logic [  COUNT_W-1:0] data_first;

  // CRC format: mode of the frame, running CRC and read length
  logic                 crc_mode_r;
  logic                 crc_mode_nxt;
  logic [   DATA_W-1:0] crc_r;
  logic [   DATA_W-1:0] crc_nxt;
  logic [   DATA_W-1:0] len_r;
  logic [   DATA_W-1:0] len_nxt;
  logic [   DATA_W-1:0] len_sel;
  logic [    LEN_W-1:0] next_index;
  logic                 send_data;
  logic                 send_crc;
  logic                 fold_r;
  logic                 fold_nxt;

  // Frame end decision
  logic                 frame_bad;
  logic                 crc_frame_short;
  logic                 crc_bad;
  logic                 crc_len_range_bad;
  logic                 crc_wr_len_bad;
  logic                 crc_rd_len_bad;
  logic                 crc_len_bad;
  logic                 frame_drop;
  logic                 frame_apply;
  logic                 frame_crc_error;
  logic                 wr_apply_r;
  logic                 wr_apply_nxt;
  logic                 drop_r;
  logic                 drop_nxt;
  logic                 crc_error_r;
  logic                 crc_error_nxt;

  // Read shift-out
  logic                 read_frame;
  logic                 load_byte;
  logic [   ADDR_W-1:0] rd_addr;
  logic [   ADDR_W-1:0] rd_addr_r;
  logic [   ADDR_W-1:0] rd_addr_nxt;
  logic [   DATA_W-1:0] tx_byte;
  logic [   DATA_W-2:0] tx_shift_r;
  logic [   DATA_W-2:0] tx_shift_nxt;
  logic                 miso_bit_nxt;
  logic                 miso_r;
  logic                 miso_nxt;
  logic                 miso_oe_r;

  assign sclk_rise = i_sclk && !sclk_prev_r;
  assign cs_fall   = !i_cs_n && cs_n_prev_r;
  assign cs_rise   = i_cs_n && !cs_n_prev_r;

  // A frame is tracked only from a CS_n fall seen while armed, so a frame cut by reset is ignored
  // until CS_n has been high again
  always_comb begin
    arm_cnt_nxt = ARM_CNT_ZERO;
    if (i_cs_n) begin
      arm_cnt_nxt = (arm_cnt_r == ARM_CNT_DONE) ? ARM_CNT_DONE : arm_cnt_r + ARM_CNT_STEP;
    end
  end

  assign armed_nxt   = armed_r || (i_cs_n && (arm_cnt_r == ARM_CNT_DONE));
  assign frame_start = cs_fall && armed_r;
  assign frame_end   = cs_rise && frame_r;

  always_comb begin
    frame_nxt = frame_r;
    if (frame_start) begin
      frame_nxt = 1'b1;
    end else if (frame_end) begin
      frame_nxt = 1'b0;
    end
  end

  // MOSI is sampled on every SCLK rise inside a tracked frame
  assign bit_sample = frame_r && !i_cs_n && sclk_rise;
  assign byte_done = bit_sample && (bit_cnt_r == BIT_CNT_LAST);
  assign cmd_byte_done = byte_done && !cmd_done_r;
  assign data_byte_done = byte_done && cmd_done_r;
  assign rx_byte = {rx_shift_r, i_mosi};

  // The frame format is the one selected when the frame starts
  assign crc_mode_nxt = frame_start ? i_crc_enable : crc_mode_r;
  assign count_sat = crc_mode_r ? COUNT_CRC_SAT : COUNT_SAT;
  // Index, among the bytes after the command, of the first data byte
  assign data_first = crc_mode_r ? CRC_WR_DATA_FIRST : COUNT_ZERO;

  always_comb begin
    bit_cnt_nxt   = bit_cnt_r;
    rx_shift_nxt  = rx_shift_r;
    data_cnt_nxt  = data_cnt_r;
    cmd_done_nxt  = cmd_done_r;
    cmd_write_nxt = cmd_write_r;
    cmd_addr_nxt  = cmd_addr_r;
    wr_data_nxt   = wr_data_r;
    if (frame_start) begin
      bit_cnt_nxt   = BIT_CNT_ZERO;
      rx_shift_nxt  = '0;
      data_cnt_nxt  = COUNT_ZERO;
      cmd_done_nxt  = 1'b0;
      cmd_write_nxt = 1'b0;
      cmd_addr_nxt  = '0;
      wr_data_nxt   = '0;
    end else if (bit_sample) begin
      // The bit counter wraps: the rise count modulo 8 is all the drop rule needs
      bit_cnt_nxt  = bit_cnt_r + BIT_CNT_STEP;
      rx_shift_nxt = rx_byte[DATA_W-2:0];
      if (cmd_byte_done) begin
        cmd_done_nxt  = 1'b1;
        cmd_write_nxt = rx_byte[CMD_WRITE_BIT];
        cmd_addr_nxt  = rx_byte[ADDR_W-1:0];
      end
      if (data_byte_done) begin
        if (data_cnt_r != count_sat) begin
          data_cnt_nxt = data_cnt_r + COUNT_STEP;
        end
        // Data byte k is staged at bits 8k+7..8k; LEN, the CRC byte and bytes past the limit are
        // not kept
        for (int byte_idx = 0; byte_idx < MAX_BYTES; byte_idx++) begin
          if (cmd_write_r && (data_cnt_r == (data_first + COUNT_W'(byte_idx)))) begin
            wr_data_nxt[DATA_W*byte_idx+:DATA_W] = rx_byte;
          end
        end
      end
    end
  end

  // CRC format. The CRC runs over every MOSI bit of a write frame, so a good frame leaves 0; for a
  // read frame it runs over the command bits and then over each returned data byte, folded in the
  // clock after the byte is loaded for shift-out (it is then {miso_r, tx_shift_r}).
  always_comb begin
    crc_nxt = crc_r;
    len_nxt = len_r;
    if (frame_start) begin
      crc_nxt = SPI_CRC_INIT;
      len_nxt = LEN_ZERO;
    end else begin
      if (bit_sample && (!cmd_done_r || cmd_write_r)) begin
        crc_nxt = spi_crc_bit(crc_r, i_mosi);
      end
      if (fold_r) begin
        crc_nxt = spi_crc_byte(crc_r, {miso_r, tx_shift_r});
      end
      if (data_byte_done && (data_cnt_r == COUNT_ZERO)) begin
        len_nxt = rx_byte;
      end
    end
  end

  // Drop rules at the end of the frame, read and write alike, without the CRC format
  assign frame_bad = (bit_cnt_r != BIT_CNT_ZERO) || (data_cnt_r == COUNT_ZERO) ||
      (data_cnt_r > COUNT_MAX);

  // With it, in order: a frame cut inside a byte or with no byte after the command is dropped; a
  // write frame with a bad CRC residue is a CRC error; then LEN against its range and the byte
  // count, LEN + 2 for a write (LEN, data, CRC) and LEN + 1 for a read. A write frame cut at any
  // byte boundary whose residue happens to be 0 fails the count.
  assign crc_frame_short = (bit_cnt_r != BIT_CNT_ZERO) || (data_cnt_r == COUNT_ZERO);
  assign crc_bad = cmd_write_r && (crc_r != CRC_GOOD);
  assign crc_len_range_bad = (len_r == LEN_ZERO) || (len_r > LEN_MAX);
  assign crc_wr_len_bad = crc_len_range_bad ||
      (LEN_W'(data_cnt_r) != (LEN_W'(len_r) + LEN_W'(CRC_WR_EXTRA)));
  assign crc_rd_len_bad = crc_len_range_bad || (LEN_W'(data_cnt_r) != (LEN_W'(len_r) + LEN_STEP));
  assign crc_len_bad = cmd_write_r ? crc_wr_len_bad : crc_rd_len_bad;

  always_comb begin
    if (crc_mode_r) begin
      frame_crc_error = !crc_frame_short && crc_bad;
      frame_drop = crc_frame_short || (!crc_bad && crc_len_bad);
    end else begin
      frame_crc_error = 1'b0;
      frame_drop = frame_bad;
    end
    frame_apply = cmd_write_r && !frame_drop && !frame_crc_error;
  end

  assign drop_nxt = frame_end && frame_drop;
  assign crc_error_nxt = frame_end && frame_crc_error;
  assign wr_apply_nxt = frame_end && frame_apply;

  // Reads: each data byte is fetched on the rise that samples the previous byte's last bit, the
  // first one in the snapshot clock (regs serve the captured values in that clock). The fetch
  // address is the command's address in that clock and the registered next address after it.
  assign read_frame = cmd_done_r && !cmd_write_r;
  assign o_rd_snapshot = cmd_byte_done && !rx_byte[CMD_WRITE_BIT];
  assign load_byte = o_rd_snapshot || (data_byte_done && read_frame);
  assign rd_addr = cmd_byte_done ? rx_byte[ADDR_W-1:0] : rd_addr_r;

  // CRC format: after data byte j - 1 the byte sent is D(j) while j < LEN, the CRC when j = LEN
  // and 0x00 after it. D0 goes out during the LEN byte; at the end of the LEN byte (index 0) the
  // length is the byte just received.
  assign len_sel = (data_cnt_r == COUNT_ZERO) ? rx_byte : len_r;
  assign next_index = LEN_W'(data_cnt_r) + LEN_STEP;
  assign send_data = !crc_mode_r || !data_byte_done || (next_index < LEN_W'(len_sel));
  assign send_crc = next_index == LEN_W'(len_sel);

  always_comb begin
    if (send_data) begin
      tx_byte = i_rd_data;
    end else if (send_crc) begin
      tx_byte = crc_r;
    end else begin
      tx_byte = BYTE_ZERO;
    end
  end

  // Each data byte loaded in the CRC format is folded into the CRC in the next clock
  assign fold_nxt = crc_mode_r && load_byte && send_data;

  always_comb begin
    rd_addr_nxt  = rd_addr_r;
    tx_shift_nxt = tx_shift_r;
    miso_bit_nxt = miso_r;
    if (load_byte) begin
      // The address wraps from 0x7F to 0x00 by the width of the counter
      rd_addr_nxt  = rd_addr + ADDR_STEP;
      tx_shift_nxt = tx_byte[DATA_W-2:0];
      miso_bit_nxt = tx_byte[DATA_W-1];
    end else if (bit_sample && read_frame) begin
      tx_shift_nxt = {tx_shift_r[DATA_W-3:0], 1'b0};
      miso_bit_nxt = tx_shift_r[DATA_W-2];
    end
  end

  // MISO is 0 whenever its enable is low; during the command byte nothing is loaded, so it is 0
  assign miso_nxt = !i_cs_n && miso_bit_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sclk_prev_r <= 1'b0;
      cs_n_prev_r <= 1'b1;
      arm_cnt_r <= ARM_CNT_ZERO;
      armed_r <= 1'b0;
      frame_r <= 1'b0;
      bit_cnt_r <= BIT_CNT_ZERO;
      rx_shift_r <= '0;
      data_cnt_r <= COUNT_ZERO;
      cmd_done_r <= 1'b0;
      cmd_write_r <= 1'b0;
      cmd_addr_r <= '0;
      wr_data_r <= '0;
      wr_apply_r <= 1'b0;
      drop_r <= 1'b0;
      crc_error_r <= 1'b0;
      crc_mode_r <= 1'b0;
      crc_r <= SPI_CRC_INIT;
      len_r <= LEN_ZERO;
      fold_r <= 1'b0;
      rd_addr_r <= '0;
      tx_shift_r <= '0;
      miso_r <= 1'b0;
      miso_oe_r <= 1'b0;
    end else begin
      sclk_prev_r <= i_sclk;
      cs_n_prev_r <= i_cs_n;
      arm_cnt_r <= arm_cnt_nxt;
      armed_r <= armed_nxt;
      frame_r <= frame_nxt;
      bit_cnt_r <= bit_cnt_nxt;
      rx_shift_r <= rx_shift_nxt;
      data_cnt_r <= data_cnt_nxt;
      cmd_done_r <= cmd_done_nxt;
      cmd_write_r <= cmd_write_nxt;
      cmd_addr_r <= cmd_addr_nxt;
      wr_data_r <= wr_data_nxt;
      wr_apply_r <= wr_apply_nxt;
      drop_r <= drop_nxt;
      crc_error_r <= crc_error_nxt;
      crc_mode_r <= crc_mode_nxt;
      crc_r <= crc_nxt;
      len_r <= len_nxt;
      fold_r <= fold_nxt;
      rd_addr_r <= rd_addr_nxt;
      tx_shift_r <= tx_shift_nxt;
      miso_r <= miso_nxt;
      miso_oe_r <= !i_cs_n;
    end
  end

  assign o_miso = miso_r;
  assign o_miso_oe = miso_oe_r;
  assign o_rd_addr = rd_addr;
  assign o_wr_apply = wr_apply_r;
  assign o_wr_addr = cmd_addr_r;
  // With CRC the bytes after the command are LEN, the data and the CRC; the count only matters with
  // an apply, when it is LEN + 2 with LEN at least 1
  assign o_wr_count = crc_mode_r ? (data_cnt_r - CRC_WR_EXTRA) : data_cnt_r;
  assign o_wr_data = wr_data_r;
  assign o_drop = drop_r;
  assign o_crc_error = crc_error_r;
  // Busy from the clock the synchronized CS_n fall is seen through the clock of the apply
  assign o_busy = frame_start || frame_r || wr_apply_r;

  // Assertions

  // A frame is applied, dropped or refused for its CRC, never two of them
  a_apply_drop_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_wr_apply, o_drop, o_crc_error}
  ));

  // The enable follows the synchronized CS_n, and MISO is 0 while it is low
  a_miso_oe_cs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_miso_oe == !$past(
      i_cs_n
  )));

  a_miso_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_miso_oe |-> !o_miso);

  // An applied frame carries 1 to MAX_BYTES data bytes and is a write
  a_apply_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_apply |-> (o_wr_count >= COUNT_STEP) && (o_wr_count <= COUNT_MAX) && cmd_write_r);

  // The staged bytes and address hold from the frame end into the apply clock
  a_apply_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_apply |-> $stable(
      o_wr_data
  ) && $stable(
      o_wr_addr
  ) && $stable(
      o_wr_count
  ));

  // Apply and drop happen only in the clock after a tracked frame ends
  a_apply_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_wr_apply || o_drop || o_crc_error) |-> $past(
      frame_end
  ));

  // A CRC error is reported only for a complete write frame of the CRC format, and an applied frame
  // of that format has a good CRC
  a_crc_error_cond :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_crc_error |-> $past(
      crc_mode_r && cmd_write_r && !crc_frame_short && (crc_r != CRC_GOOD)
  ));

  a_crc_apply_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_wr_apply && crc_mode_r |-> $past(
      crc_r == CRC_GOOD
  ));

  // An applied frame of the CRC format writes exactly LEN bytes, and its byte count was LEN + 2
  a_crc_apply_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_apply && crc_mode_r |-> (DATA_W'(o_wr_count) == len_r) && (len_r != LEN_ZERO) &&
      (len_r <= LEN_MAX));

  // The frame format changes only at a frame start
  a_crc_mode_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      crc_mode_r
  ) |-> $past(
      frame_start
  ));

  // A CRC fold never meets a MOSI step: it lies between two SCLK rises of a read frame
  a_crc_fold_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fold_r |-> read_frame && crc_mode_r);

  // Without the CRC format every byte loaded for shift-out is the register read
  a_plain_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !crc_mode_r |-> (tx_byte == i_rd_data));

  // The frame is busy through the apply clock
  a_busy_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_apply |-> o_busy);

  // Strobes are one clock wide
  a_apply_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_apply |=> !o_wr_apply);

  a_drop_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |=> !o_drop);

  a_crc_error_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_crc_error |=> !o_crc_error);

  a_snapshot_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_snapshot |=> !o_rd_snapshot);

  // The data byte count never passes its saturation value
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_cnt_r <= COUNT_CRC_SAT);

  a_plain_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !crc_mode_r |-> data_cnt_r <= COUNT_SAT);

  // No frame is tracked before the slave has seen CS_n high after reset
  a_frame_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> armed_r);

endmodule
