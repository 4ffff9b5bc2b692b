// olive_sync top level: CAN bit timing and synchronization engine with an SPI register port.
// Wiring only; the timing defaults and limits are parameters checked at elaboration.
module olive_sync_top
  import olive_sync_pkg::*;
#(
    parameter int PRESCALER = DEFAULT_PRESCALER,
    parameter int PROP_SEG = DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = DEFAULT_PHASE_SEG2,
    parameter int SJW = DEFAULT_SJW,
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS,
    parameter int SPI_MAX_BYTES = DEFAULT_SPI_MAX_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,
    // CAN transceiver
    input logic i_can_rx,
    output logic o_can_tx,
    // SPI slave
    input logic i_spi_sclk,
    input logic i_spi_cs_n,
    input logic i_spi_mosi,
    output logic o_spi_miso,
    output logic o_spi_miso_oe,
    // Bit interface to the bit-stream layer
    input logic i_tx_bit,
    input logic i_tx_enable,
    output logic o_tx_point,
    output logic o_sample_point,
    output logic o_sampled_bit,
    output logic o_bit_error,
    output logic o_hard_sync,
    output logic o_resync,
    output logic o_bus_idle,
    output logic o_hs_enabled,
    output logic o_irq,
    output op_mode_e o_mode
);

  // A parameter set that the configuration check would refuse is an elaboration error
  if (!timing_params_legal(PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW)) begin : g_bad_timing
    $error("olive_sync_top: illegal timing parameters");
  end
  if ((DOM_TIMEOUT_CLKS < DOM_TIMEOUT_MIN) || (DOM_TIMEOUT_CLKS > DOM_TIMEOUT_MAX))
  begin : g_bad_timeout
    $error("olive_sync_top: DOM_TIMEOUT_CLKS out of range");
  end
  if ((SPI_MAX_BYTES < 1) || (SPI_MAX_BYTES > SPI_MAX_BYTES_LIMIT)) begin : g_bad_spi_limit
    $error("olive_sync_top: SPI_MAX_BYTES out of range");
  end

  // Synchronized inputs
  logic rx_sync;
  logic sclk_sync;
  logic cs_n_sync;
  logic mosi_sync;

  // Receive path
  logic rx_level;
  logic rx_fall;
  logic rx_pending;

  // Bit timing
  sync_action_e action;
  logic [POS_W-1:0] position;
  segment_e segment;
  logic sample_now;
  logic bit_end;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic hard_sync;
  logic resync;
  logic resync_limited;
  logic phase_valid;
  logic [PHASE_W-1:0] phase_error;

  // Bus monitor and transmit control
  logic hs_enable;
  logic bus_idle;
  logic bus_dom_timeout;
  logic bus_dom_timeout_set;
  logic can_tx;
  logic tx_level;
  logic tx_dominant;
  logic sample_value;
  logic loop_valid;
  logic [LOOP_DELAY_W-1:0] loop_delay;
  logic loop_late;
  logic bit_error;
  logic tx_timeout_set;
  logic tx_released;

  // Configuration and register port
  timing_t shadow;
  timing_t active;
  timing_derived_t derived;
  timing_derived_t run_derived;
  mode_cfg_t shadow_mode;
  mode_cfg_t active_mode;
  logic [FIELD_PARITY_W-1:0] shadow_parity;
  op_mode_e mode;
  logic sam;
  op_mode_e run_mode;
  logic run_sam;
  logic loopback_internal;
  logic fail_silent;
  logic config_fault_set;
  logic config_fault;
  logic shadow_written;
  logic shadow_pending;
  logic shadow_valid;
  logic cfg_commit;
  logic cfg_refused;
  logic [ADDR_W-1:0] rd_addr;
  logic [DATA_W-1:0] rd_data;
  logic rd_snapshot;
  logic wr_apply;
  logic [ADDR_W-1:0] wr_addr;
  logic [3:0] wr_count;
  logic [8*SPI_MAX_BYTES_LIMIT-1:0] wr_data;
  logic spi_drop;
  logic spi_crc_error;
  logic spi_crc_enable;
  logic spi_busy;
  logic irq;
  logic miso;
  logic miso_oe;

  olive_sync_sync #(
      .RESET_LEVEL(RECESSIVE)
  ) u_sync_rx (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_can_rx),
      .o_sync (rx_sync)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b0)
  ) u_sync_sclk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_spi_sclk),
      .o_sync (sclk_sync)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b1)
  ) u_sync_cs_n (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_spi_cs_n),
      .o_sync (cs_n_sync)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b0)
  ) u_sync_mosi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_spi_mosi),
      .o_sync (mosi_sync)
  );

  // Internal loopback feeds the filter from the transmit level, behind the pin synchronizer. The
  // timing units run on the set in use: the active set, or the default set while fail-silent.
  assign loopback_internal = (run_mode == MODE_LOOPBACK_INTERNAL);

  olive_sync_rx_filter u_rx_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_sync     (rx_sync),
      .i_tx_level    (tx_level),
      .i_loopback    (loopback_internal),
      .i_prescaler   (run_derived.prescaler),
      .i_config_fault(config_fault),
      .o_rx_level    (rx_level),
      .o_rx_fall     (rx_fall),
      .o_pending     (rx_pending)
  );

  olive_sync_resync u_resync (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_fall     (rx_fall),
      .i_position    (position),
      .i_segment     (segment),
      .i_prev_sample (sampled_bit),
      .i_sample_now  (sample_now),
      .i_hs_enable   (hs_enable),
      .i_tx_dominant (tx_dominant),
      .i_derived     (run_derived),
      .i_config_fault(config_fault),
      .o_action      (action),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_limited     (resync_limited),
      .o_phase_valid (phase_valid),
      .o_phase_error (phase_error)
  );

  olive_sync_seg_fsm u_seg_fsm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_derived     (run_derived),
      .i_action      (action),
      .i_rx_level    (rx_level),
      .i_sam         (run_sam),
      .i_config_fault(config_fault),
      .o_position    (position),
      .o_segment     (segment),
      .o_sample_now  (sample_now),
      .o_sample_value(sample_value),
      .o_bit_end     (bit_end),
      .o_tx_point    (tx_point),
      .o_sample_point(sample_point),
      .o_sampled_bit (sampled_bit)
  );

  olive_sync_bus_mon #(
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT_CLKS)
  ) u_bus_mon (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sample_now     (sample_now),
      .i_sample_value   (sample_value),
      .i_rx_level       (rx_level),
      .o_hs_enable      (hs_enable),
      .o_bus_idle       (bus_idle),
      .o_dom_timeout    (bus_dom_timeout),
      .o_dom_timeout_set(bus_dom_timeout_set)
  );

  olive_sync_tx_ctrl #(
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT_CLKS)
  ) u_tx_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tx_point      (tx_point),
      .i_tx_bit        (i_tx_bit),
      .i_tx_enable     (i_tx_enable),
      .i_sample_now    (sample_now),
      .i_sample_value  (sample_value),
      .i_rx_fall       (rx_fall),
      .i_segment       (segment),
      .i_prescaler     (run_derived.prescaler),
      .i_mode          (run_mode),
      .i_fail_silent   (fail_silent),
      .o_can_tx        (can_tx),
      .o_tx_level      (tx_level),
      .o_bit_error     (bit_error),
      .o_tx_timeout_set(tx_timeout_set),
      .o_tx_released   (tx_released),
      .o_loop_valid    (loop_valid),
      .o_loop_delay    (loop_delay),
      .o_loop_late     (loop_late)
  );

  // The transmitter rule looks at what the node transmits, which in internal loopback is not
  // the pin
  assign tx_dominant = (tx_level == DOMINANT);

  olive_sync_spi_slave #(
      .MAX_BYTES(SPI_MAX_BYTES)
  ) u_spi_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sclk       (sclk_sync),
      .i_cs_n       (cs_n_sync),
      .i_mosi       (mosi_sync),
      .i_rd_data    (rd_data),
      .i_crc_enable (spi_crc_enable),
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

  olive_sync_regs #(
      .PRESCALER (PRESCALER),
      .PROP_SEG  (PROP_SEG),
      .PHASE_SEG1(PHASE_SEG1),
      .PHASE_SEG2(PHASE_SEG2),
      .SJW       (SJW)
  ) u_regs (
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
      .i_bus_idle           (bus_idle),
      .i_hs_enable          (hs_enable),
      .i_shadow_pending     (shadow_pending),
      .i_shadow_valid       (shadow_valid),
      .i_bus_dom_timeout    (bus_dom_timeout),
      .i_tx_released        (tx_released),
      .i_segment            (segment),
      .i_fail_silent        (fail_silent),
      .i_bit_error          (bit_error),
      .i_bus_dom_timeout_set(bus_dom_timeout_set),
      .i_tx_timeout_set     (tx_timeout_set),
      .i_cfg_refused        (cfg_refused),
      .i_cfg_commit         (cfg_commit),
      .i_spi_drop           (spi_drop),
      .i_resync_limited     (resync_limited),
      .i_phase_valid        (phase_valid),
      .i_phase_error        (phase_error),
      .i_hard_sync          (hard_sync),
      .i_resync             (resync),
      .i_loop_valid         (loop_valid),
      .i_loop_delay         (loop_delay),
      .i_loop_late          (loop_late),
      .i_config_fault_set   (config_fault_set),
      .i_active             (active),
      .i_active_mode        (active_mode),
      .o_shadow             (shadow),
      .o_shadow_mode        (shadow_mode),
      .o_shadow_parity      (shadow_parity),
      .o_shadow_written     (shadow_written),
      .o_spi_crc_enable     (spi_crc_enable),
      .o_irq                (irq)
  );

  olive_sync_cfg #(
      .PRESCALER (PRESCALER),
      .PROP_SEG  (PROP_SEG),
      .PHASE_SEG1(PHASE_SEG1),
      .PHASE_SEG2(PHASE_SEG2),
      .SJW       (SJW)
  ) u_cfg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_shadow          (shadow),
      .i_shadow_mode     (shadow_mode),
      .i_shadow_parity   (shadow_parity),
      .i_shadow_written  (shadow_written),
      .i_bit_end         (bit_end),
      .i_bus_idle        (bus_idle),
      .i_spi_busy        (spi_busy),
      .i_rx_pending      (rx_pending),
      .i_rx_level        (rx_level),
      .o_active          (active),
      .o_active_mode     (active_mode),
      .o_derived         (derived),
      .o_mode            (mode),
      .o_sam             (sam),
      .o_run_derived     (run_derived),
      .o_run_mode        (run_mode),
      .o_run_sam         (run_sam),
      .o_pending         (shadow_pending),
      .o_shadow_valid    (shadow_valid),
      .o_commit          (cfg_commit),
      .o_refused         (cfg_refused),
      .o_fail_silent     (fail_silent),
      .o_config_fault_set(config_fault_set),
      .o_config_fault    (config_fault)
  );

  assign o_can_tx = can_tx;
  assign o_spi_miso = miso;
  assign o_spi_miso_oe = miso_oe;
  assign o_tx_point = tx_point;
  assign o_sample_point = sample_point;
  assign o_sampled_bit = sampled_bit;
  assign o_bit_error = bit_error;
  assign o_hard_sync = hard_sync;
  assign o_resync = resync;
  assign o_bus_idle = bus_idle;
  assign o_hs_enabled = hs_enable;
  assign o_irq = irq;
  assign o_mode = mode;

  // Assertions: invariants that span units, seen at the pins and the unit boundaries
`ifndef SYNTHESIS
  logic mode_holds_pin;
  logic awaiting_sample_r;

  assign mode_holds_pin = (run_mode == MODE_LISTEN_ONLY) || (run_mode == MODE_LOOPBACK_INTERNAL);

  // Set by a transmit point, cleared by the sample point of that bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awaiting_sample_r <= 1'b0;
    end else if (config_fault) begin
      // A corrupted set may skip sample points; the history restarts with the repaired set
      awaiting_sample_r <= 1'b0;
    end else if (o_tx_point) begin
      awaiting_sample_r <= 1'b1;
    end else if (o_sample_point) begin
      awaiting_sample_r <= 1'b0;
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // Transmit and sample points strictly alternate, one of each per bit
  a_top_tx_alternates : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    o_tx_point |-> !awaiting_sample_r && !o_sample_point);

  a_top_sample_alternates : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    o_sample_point |-> awaiting_sample_r);

  // The pin changes only in the clock after a transmit point, at a dominant-timeout release, or
  // to recessive under a fail-silent or mode hold
  a_top_can_tx_changes : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$stable(o_can_tx)
    |-> $past(o_tx_point) || tx_timeout_set
        || ((o_can_tx == RECESSIVE) && ($past(fail_silent) || $past(mode_holds_pin))));

  // Listen-only, internal loopback and fail-silent keep the pin recessive
  a_top_can_tx_held : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && ($past(mode_holds_pin) || $past(fail_silent)) |-> (o_can_tx == RECESSIVE));

  // In the modes that drive the pin, the pin is the transmit level
  a_top_pin_is_level : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(mode_holds_pin) && !$past(fail_silent) && !mode_holds_pin
    |-> (o_can_tx == tx_level));

  // A hard sync and a resync never come from one edge
  a_top_sync_exclusive : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(o_hard_sync && o_resync));

  // The active set and mode change only at the end of a bit on an idle bus
  a_top_active_at_idle_bit_end : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    $past(i_rst_n) && !$past(config_fault) && (!$stable(active) || !$stable(active_mode))
    |-> $past(bit_end) && $past(bus_idle) && cfg_commit);

  a_top_mode_on_commit : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    $past(i_rst_n) && !$past(config_fault) && !$stable(o_mode) |-> cfg_commit);

  // No bit error is flagged in listen-only
  a_top_no_bit_error_listen : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && ($past(run_mode) == MODE_LISTEN_ONLY) |-> !o_bit_error);

  // The interrupt pin is exactly the OR of both flag registers under their masks
  a_top_irq_is_masked_flags : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_irq == ((|(u_regs.flags_r & u_regs.irq_mask_r)) || (|(u_regs.flags2_r & u_regs.irq_mask2_r))));

  // The prescaler changes only while the receive filter is quiet (a commit condition)
  a_top_prescaler_changes_quiet : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    rx_pending |=> $stable(run_derived.prescaler) || !rx_pending);

  // Outside fail-silent the timing units run on the active set, inside it on the default set
  a_top_run_active : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !fail_silent |-> (run_derived == derived) && (run_mode == mode) && (run_sam == sam));

  a_top_run_default : assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    fail_silent |-> (run_mode == MODE_NORMAL) && !run_sam);

  // A loop-delay record needs a pin the node drives
  a_top_loop_needs_pin : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || config_fault)
    loop_valid |-> !$past(mode_holds_pin));

  // verilog_format: on
`endif

endmodule
