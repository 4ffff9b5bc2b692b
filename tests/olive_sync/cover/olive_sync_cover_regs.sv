// Cover points of the register file: counter saturation, CLEAR_COUNTERS against an event, a flag
// cleared in the clock of its event, the configuration lock, the interrupt, the read snapshot.
module olive_sync_cover_regs (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_rd_snapshot,
    input logic        i_irq,
    input logic        i_hard_sync,
    input logic        i_resync,
    input logic        i_bit_error,
    input logic        i_spi_drop,
    input logic        i_cfg_refused,
    input logic        i_phase_valid,
    input logic [15:0] i_hard_sync_count,
    input logic [15:0] i_resync_count,
    input logic [15:0] i_bit_error_count,
    input logic [ 7:0] i_spi_drop_count,
    input logic [ 7:0] i_config_refused_count,
    input logic        i_clear_counters,
    input logic        i_flag_cleared_on_event,
    input logic        i_locked_write
);

  // A 16-bit and an 8-bit counter at their maximum when their event comes again
  c_counter16_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_hard_sync_count == 16'hFFFF) && i_hard_sync) ||
      ((i_resync_count == 16'hFFFF) && i_resync) ||
      ((i_bit_error_count == 16'hFFFF) && i_bit_error));

  c_counter8_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_spi_drop_count == 8'hFF) && i_spi_drop) ||
      ((i_config_refused_count == 8'hFF) && i_cfg_refused));

  c_clear_counters :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_counters);

  // CLEAR_COUNTERS in the clock of a counted event: the clear wins
  c_clear_with_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_counters && (i_hard_sync || i_resync || i_bit_error || i_phase_valid));

  // Writing 1 to a flag in the clock of its event: the event wins
  c_flag_clear_with_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flag_cleared_on_event);

  c_locked_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_locked_write);

  c_irq_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_irq));

  c_read_snapshot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_snapshot);

endmodule

bind olive_sync_regs olive_sync_cover_regs u_cover_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rd_snapshot(i_rd_snapshot),
    .i_irq(o_irq),
    .i_hard_sync(i_hard_sync),
    .i_resync(i_resync),
    .i_bit_error(i_bit_error),
    .i_spi_drop(i_spi_drop),
    .i_cfg_refused(i_cfg_refused),
    .i_phase_valid(i_phase_valid),
    .i_hard_sync_count(counters_r.hard_sync_count),
    .i_resync_count(counters_r.resync_count),
    .i_bit_error_count(counters_r.bit_error_count),
    .i_spi_drop_count(counters_r.spi_drop_count),
    .i_config_refused_count(counters_r.config_refused_count),
    .i_clear_counters(clear_counters),
    .i_flag_cleared_on_event((wr_flags && |(flags_byte & flag_events)) ||
                             (wr_flags2 && |(flags2_byte & flag2_events))),
    .i_locked_write(locked_write)
);
