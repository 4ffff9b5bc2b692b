// Formal harness of the SPI slave and the register file on free synchronized SPI pins and free
// status and event inputs: a write frame that is cut off a byte boundary, has no data byte, has
// too many data bytes or, in the CRC format, a bad CRC changes no register. An independent frame
// monitor, written from the specification's drop rules, classifies the frames.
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

  // Frame monitor: SCLK rises counted while CS_n is low after its fall, the write bit (the first
  // bit), and the CRC-8 over every MOSI bit (polynomial 0x07, initial 0xFF, MSB first)
  localparam int RISE_W = 7;
  localparam logic [RISE_W-1:0] RISE_SAT = '1;
  localparam int BYTE_W = RISE_W - 3;

  function automatic logic [7:0] crc_step(input logic [7:0] crc, input logic data_bit);
    logic feedback;
    feedback = crc[7] ^ data_bit;
    return {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
  endfunction

  logic cs_prev_r;
  logic sclk_prev_r;
  logic frame_on_r;
  logic [RISE_W-1:0] rises_r;
  logic write_r;
  logic [7:0] crc_r;
  logic crc_format_r;
  logic cs_fall;
  logic cs_rise;
  logic sclk_rise;
  logic [BYTE_W-1:0] bytes;
  logic truncated;
  logic bad_length;
  logic bad_frame_end;

  assign cs_fall = cs_prev_r && !i_cs_n;
  assign cs_rise = !cs_prev_r && i_cs_n;
  assign sclk_rise = i_sclk && !sclk_prev_r;
  assign bytes = rises_r[RISE_W-1:3];
  assign truncated = (rises_r[2:0] != 3'd0) || (int'(bytes) < 2);
  // Data bytes: the bytes after the command, less the CRC byte in the CRC format
  assign bad_length = crc_format_r ? ((int'(bytes) - 2 < 1) || (int'(bytes) - 2 > MAX_BYTES))
                                   : (int'(bytes) - 1 > MAX_BYTES);
  assign bad_frame_end = cs_rise && frame_on_r && write_r
      && (truncated || bad_length || (crc_format_r && (crc_r != 8'h00)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_prev_r <= 1'b1;
      sclk_prev_r <= 1'b0;
      frame_on_r <= 1'b0;
      rises_r <= '0;
      write_r <= 1'b0;
      crc_r <= 8'hFF;
      crc_format_r <= 1'b0;
    end else begin
      cs_prev_r   <= i_cs_n;
      sclk_prev_r <= i_sclk;
      if (cs_fall) begin
        frame_on_r <= 1'b1;
        rises_r <= '0;
        write_r <= 1'b0;
        crc_r <= 8'hFF;
        crc_format_r <= crc_enable;
      end else if (cs_rise) begin
        frame_on_r <= 1'b0;
      end else if (frame_on_r && !i_cs_n && sclk_rise) begin
        rises_r <= (rises_r == RISE_SAT) ? RISE_SAT : rises_r + 1'b1;
        if (rises_r == '0) begin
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
