// Formal harness of the SPI slave and the register file on free synchronized SPI pins and free
// status and event inputs: a write frame that is cut off a byte boundary, has no data byte, has
// too many data bytes or, in the CRC format (CMD, LEN, data, CRC), a bad CRC residue, a LEN out
// of range or a byte count other than LEN + 2 changes no register. An independent frame monitor,
// written from the specification's drop rules, classifies the frames.
module fv_spi_regs
  import olive_sync_pkg::*;
#(
    parameter string PROPERTY = "",
    parameter int MAX_BYTES = DEFAULT_SPI_MAX_BYTES
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_sclk,
    input logic                         i_cs_n,
    input logic                         i_mosi,
    input logic                         i_bus_idle,
    input logic                         i_hs_enable,
    input logic                         i_shadow_pending,
    input logic                         i_shadow_valid,
    input logic                         i_bus_dom_timeout,
    input logic                         i_tx_released,
    input segment_e                     i_segment,
    input logic                         i_fail_silent,
    input logic                         i_bit_error,
    input logic                         i_bus_dom_timeout_set,
    input logic                         i_tx_timeout_set,
    input logic                         i_cfg_refused,
    input logic                         i_cfg_commit,
    input logic                         i_resync_limited,
    input logic                         i_phase_valid,
    input logic      [     PHASE_W-1:0] i_phase_error,
    input logic                         i_hard_sync,
    input logic                         i_resync,
    input logic                         i_loop_valid,
    input logic      [LOOP_DELAY_W-1:0] i_loop_delay,
    input logic                         i_loop_late,
    input logic                         i_config_fault_set,
    input timing_t                      i_active,
    input mode_cfg_t                    i_active_mode
);

  logic miso;
  logic miso_oe;
  logic [ADDR_W-1:0] rd_addr;
  logic rd_snapshot;
  logic wr_apply;
  logic [ADDR_W-1:0] wr_addr;
  logic [3:0] wr_count;
  logic [DATA_W*SPI_MAX_BYTES_LIMIT-1:0] wr_data;
  logic spi_drop;
  logic spi_crc_error;
  logic spi_busy;
  logic [DATA_W-1:0] rd_data;
  logic crc_enable;
  timing_t shadow;
  mode_cfg_t shadow_mode;
  logic [FIELD_PARITY_W-1:0] shadow_parity;
  logic shadow_written;
  logic irq;

  olive_sync_spi_slave #(
      .MAX_BYTES(MAX_BYTES)
  ) u_spi_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sclk       (i_sclk),
      .i_cs_n       (i_cs_n),
      .i_mosi       (i_mosi),
      .i_rd_data    (rd_data),
      .i_crc_enable (crc_enable),
      .o_miso       (miso),
      .o_miso_oe    (miso_oe),
      .o_rd_addr    (rd_addr),
      .o_rd_snapshot(rd_snapshot),
      .o_wr_apply   (wr_apply),
      .o_wr_addr    (wr_addr),
      .o_wr_count   (wr_count),
      .o_wr_data    (wr_data),
      .o_drop       (spi_drop),
      .o_crc_error  (spi_crc_error),
      .o_busy       (spi_busy)
  );

  olive_sync_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_wr_apply           (wr_apply),
      .i_wr_addr            (wr_addr),
      .i_wr_count           (wr_count),
      .i_wr_data            (wr_data),
      .i_rd_addr            (rd_addr),
      .i_rd_snapshot        (rd_snapshot),
      .o_rd_data            (rd_data),
      .i_spi_crc_error      (spi_crc_error),
      .i_bus_idle           (i_bus_idle),
      .i_hs_enable          (i_hs_enable),
      .i_shadow_pending     (i_shadow_pending),
      .i_shadow_valid       (i_shadow_valid),
      .i_bus_dom_timeout    (i_bus_dom_timeout),
      .i_tx_released        (i_tx_released),
      .i_segment            (i_segment),
      .i_fail_silent        (i_fail_silent),
      .i_bit_error          (i_bit_error),
      .i_bus_dom_timeout_set(i_bus_dom_timeout_set),
      .i_tx_timeout_set     (i_tx_timeout_set),
      .i_cfg_refused        (i_cfg_refused),
      .i_cfg_commit         (i_cfg_commit),
      .i_spi_drop           (spi_drop),
      .i_resync_limited     (i_resync_limited),
      .i_phase_valid        (i_phase_valid),
      .i_phase_error        (i_phase_error),
      .i_hard_sync          (i_hard_sync),
      .i_resync             (i_resync),
      .i_loop_valid         (i_loop_valid),
      .i_loop_delay         (i_loop_delay),
      .i_loop_late          (i_loop_late),
      .i_config_fault_set   (i_config_fault_set),
      .i_active             (i_active),
      .i_active_mode        (i_active_mode),
      .o_shadow             (shadow),
      .o_shadow_mode        (shadow_mode),
      .o_shadow_parity      (shadow_parity),
      .o_shadow_written     (shadow_written),
      .o_spi_crc_enable     (crc_enable),
      .o_irq                (irq)
  );

  // Frame monitor: SCLK rises counted while CS_n is low after its fall, as the bit within the byte
  // and the number of complete bytes (saturating above any legal frame); the write bit (the first
  // bit), the second byte (LEN in the CRC format), the last seven bits and the CRC-8 over every
  // MOSI bit (polynomial 0x07, initial 0xFF, MSB first)
  localparam int BYTES_W = 4;
  localparam logic [BYTES_W-1:0] BYTES_SAT = '1;

  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic data_bit);
    logic feedback;
    feedback = crc[7] ^ data_bit;
    return {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
  endfunction

  logic cs_prev_r;
  logic sclk_prev_r;
  logic frame_on_r;
  logic [2:0] bit_in_byte_r;
  logic [BYTES_W-1:0] bytes_r;
  logic write_r;
  logic [6:0] last_bits_r;
  logic [7:0] second_byte_r;
  logic [7:0] crc_r;
  logic crc_format_r;
  logic cs_fall;
  logic cs_rise;
  logic sclk_rise;
  logic truncated;
  logic bad_length;
  logic bad_frame_end;

  assign cs_fall = cs_prev_r && !i_cs_n;
  assign cs_rise = !cs_prev_r && i_cs_n;
  assign sclk_rise = i_sclk && !sclk_prev_r;
  assign truncated = (bit_in_byte_r != 3'd0) || (int'(bytes_r) < 2);
  // Without CRC every byte after the command is data; with it LEN, LEN data bytes and the CRC
  assign bad_length = crc_format_r ? ((int'(second_byte_r) < 1) || (int'(second_byte_r) > MAX_BYTES)
      || (int'(bytes_r) - 1 != int'(second_byte_r) + 2)) : (int'(bytes_r) - 1 > MAX_BYTES);
  assign bad_frame_end = cs_rise && frame_on_r && write_r
      && (truncated || bad_length || (crc_format_r && (crc_r != 8'h00)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_prev_r <= 1'b1;
      sclk_prev_r <= 1'b0;
      frame_on_r <= 1'b0;
      bit_in_byte_r <= '0;
      bytes_r <= '0;
      write_r <= 1'b0;
      last_bits_r <= '0;
      second_byte_r <= '0;
      crc_r <= 8'hFF;
      crc_format_r <= 1'b0;
    end else begin
      cs_prev_r   <= i_cs_n;
      sclk_prev_r <= i_sclk;
      if (cs_fall) begin
        frame_on_r <= 1'b1;
        bit_in_byte_r <= '0;
        bytes_r <= '0;
        write_r <= 1'b0;
        last_bits_r <= '0;
        second_byte_r <= '0;
        crc_r <= 8'hFF;
        crc_format_r <= crc_enable;
      end else if (cs_rise) begin
        frame_on_r <= 1'b0;
      end else if (frame_on_r && !i_cs_n && sclk_rise) begin
        bit_in_byte_r <= bit_in_byte_r + 1'b1;
        last_bits_r   <= {last_bits_r[5:0], i_mosi};
        if (bit_in_byte_r == 3'd7) begin
          bytes_r <= (bytes_r == BYTES_SAT) ? BYTES_SAT : bytes_r + 1'b1;
          if (bytes_r == BYTES_W'(1)) begin
            second_byte_r <= {last_bits_r, i_mosi};
          end
        end
        if ((bytes_r == '0) && (bit_in_byte_r == 3'd0)) begin
          write_r <= i_mosi;
        end
        crc_r <= crc_step(crc_r, i_mosi);
      end
    end
  end

  // The registers a write can change: shadow set with its parity, CONTROL, the interrupt masks;
  // a flag falls only by a write of 1
  typedef struct packed {
    timing_t shadow;
    mode_cfg_t shadow_mode;
    logic [FIELD_PARITY_W-1:0] shadow_parity;
    logic lock;
    logic crc_en;
    logic [FLAG_COUNT-1:0] irq_mask;
    logic [FLAG2_COUNT-1:0] irq_mask2;
  } written_regs_t;

  written_regs_t written_regs;
  written_regs_t written_regs_r;
  logic [FLAG_COUNT-1:0] flags_r;
  logic [FLAG2_COUNT-1:0] flags2_r;
  logic bad_end_r;
  logic bad_end_d_r;

  assign written_regs = '{
          shadow: u_regs.shadow_r,
          shadow_mode: u_regs.shadow_mode_r,
          shadow_parity: u_regs.shadow_parity_r,
          lock: u_regs.lock_r,
          crc_en: u_regs.crc_en_r,
          irq_mask: u_regs.irq_mask_r,
          irq_mask2: u_regs.irq_mask2_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_end_r   <= 1'b0;
      bad_end_d_r <= 1'b0;
    end else begin
      bad_end_r   <= bad_frame_end;
      bad_end_d_r <= bad_end_r;
    end
    written_regs_r <= written_regs;
    flags_r <= u_regs.flags_r;
    flags2_r <= u_regs.flags2_r;
  end

  logic check;

  fv_armed u_armed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_check(check)
  );

  // Induction invariants: a frame is open only while CS_n is low; while the slave tracks a frame, its counts, command, LEN and CRC are the
  // monitor's (the CRC of a read frame also takes the returned bytes, so only up to its command)
  // The slave's count of bytes after the command saturates one above the longest legal frame
  int   slave_sat;
  logic slave_agrees;

  assign slave_sat = crc_format_r ? MAX_BYTES + 3 : MAX_BYTES + 1;

  always_comb begin
    slave_agrees = 1'b1;
    if (u_spi_slave.frame_r) begin
      slave_agrees = frame_on_r && (u_spi_slave.bit_cnt_r == bit_in_byte_r)
          && (u_spi_slave.rx_shift_r == last_bits_r)
          && (u_spi_slave.crc_mode_r == crc_format_r)
          && (u_spi_slave.cmd_done_r == (bytes_r != '0))
          && (!u_spi_slave.cmd_done_r || (u_spi_slave.cmd_write_r == write_r))
          && (int'(u_spi_slave.data_cnt_r) == ((bytes_r == '0) ? 0
              : ((int'(bytes_r) - 1 > slave_sat) ? slave_sat : int'(bytes_r) - 1)))
          && ((int'(bytes_r) < 2) || (u_spi_slave.len_r == second_byte_r))
          && ((u_spi_slave.cmd_done_r && !u_spi_slave.cmd_write_r) || (u_spi_slave.crc_r == crc_r));
    end
  end

  if (PROPERTY != "") begin : g_invariants
    fv_assert u_edges (
        .i_check(check),
        .i_ok   ((cs_prev_r == u_spi_slave.cs_n_prev_r) && (sclk_prev_r == u_spi_slave.sclk_prev_r)
                 && (!frame_on_r || !cs_prev_r))
    );
    fv_assert u_slave (
        .i_check(check),
        .i_ok   (slave_agrees)
    );
    fv_assert u_fold (
        .i_check(check),
        .i_ok(!u_spi_slave.fold_r || (u_spi_slave.cmd_done_r && !u_spi_slave.cmd_write_r))
    );
    // Inside the command byte the write bit is the oldest bit shifted in
    fv_assert u_write_bit (
        .i_check(check),
        .i_ok   ((bytes_r != '0) || (bit_in_byte_r == 3'd0)
                 || (write_r == last_bits_r[bit_in_byte_r-3'd1]))
    );
  end

  // In the clock after a bad write frame's end no apply reaches the registers, and in the clock
  // after that no written register has changed and no flag has fallen
  if ((PROPERTY == "bad_frame_changes_nothing") || (PROPERTY == "all"))
  begin : g_bad_frame_changes_nothing
    fv_assert u_check (
        .i_check(check),
        .i_ok   (!(bad_end_r && wr_apply) && !(bad_end_d_r && ((written_regs != written_regs_r)
                 || ((flags_r & ~u_regs.flags_r) != '0) || ((flags2_r & ~u_regs.flags2_r) != '0))))
    );
  end

endmodule
