// Unit test of recovery from configuration upsets: regs, cfg, rx_filter, resync, seg_fsm, bus_mon
// and tx_ctrl wired as the specification's block diagram, the protected flops forced to every
// class of illegal value and to random flips; bits keep ending within the longest legal bit, the
// node runs fail-silent on the default set, and a commit of a good shadow set repairs it.
`timescale 1ns / 1ps
module tb_cfg_upset;
  import olive_sync_pkg::*;
  import olive_sync_tb_cfg_model::*;

  localparam realtime HALF_PERIOD_NS = 12.5;
  localparam realtime MODEL_AFTER_NS = 0.5;  // the model takes the edge's strobes after the edge
  localparam realtime STIMULUS_AFTER_NS = 1.0;  // the stimulus and the upsets come after that
  localparam int WATCHDOG_CLOCKS = 20000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int DOM_TIMEOUT = DOM_TIMEOUT_MAX;  // far beyond any run of dominant bits here
  localparam int LONGEST_BIT_CLOCKS = LONGEST_BIT_LAST + 1;  // 255 x 65, the specification's
  localparam int READY_CLOCKS = 11;
  // A repair write waits for the idle count and a bit end: at most 11 bits of the longest kind
  localparam int REPAIR_LIMIT_CLOCKS = READY_CLOCKS + (BUS_IDLE_BITS + 4) * LONGEST_BIT_CLOCKS;
  localparam int BUS_IDLE_SAMPLES = BUS_IDLE_BITS;
  localparam int CHECK_BITS = 3;  // bits watched after an upset and after a repair
  localparam int CLASS_REPEATS = 3;
  localparam int RANDOM_UPSETS = 160;
  localparam int NUM_SHADOW_BYTES = 7;
  localparam int BYTE_BITS = 8;
  localparam int PER_MILLE = 1000;

  // The protected flops, by the names of the specification
  localparam int FLOP_ACTIVE = 0;
  localparam int FLOP_ACTIVE_MODE = 1;
  localparam int FLOP_FIELD_PARITY = 2;
  localparam int FLOP_DERIVED = 3;
  localparam int FLOP_DERIVED_PARITY = 4;
  localparam int FLOP_SHADOW = 5;
  localparam int FLOP_SHADOW_MODE = 6;
  localparam int FLOP_SHADOW_PARITY = 7;
  localparam int NUM_FLOPS = 8;
  localparam int FLOP_BITS[NUM_FLOPS] = '{
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W,
      $bits(timing_derived_t),
      DERIVED_PARITY_W,
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W
  };
  localparam string FLOP_NAME[NUM_FLOPS] = '{
      "cfg.active_r",
      "cfg.active_mode_r",
      "cfg.field_parity_r",
      "cfg.derived_r",
      "cfg.derived_parity_r",
      "regs.shadow_r",
      "regs.shadow_mode_r",
      "regs.shadow_parity_r"
  };

  // Classes of injected values
  localparam int CLASS_SP_BEYOND_END = 0;
  localparam int CLASS_PS1_BEYOND_END = 1;
  localparam int CLASS_SAM_BEYOND_END = 2;
  localparam int CLASS_BIT_LAST_SHORT = 3;
  localparam int CLASS_BIT_LAST_HUGE = 4;
  localparam int CLASS_SP_IN_SYNC = 5;
  localparam int CLASS_PRESCALER_ZERO_FIELD = 6;
  localparam int CLASS_PRESCALER_ZERO_DERIVED = 7;
  localparam int CLASS_PRESCALER_OVERSIZED = 8;
  localparam int CLASS_SJW_ABOVE_PS2 = 9;
  localparam int CLASS_SJW_CLKS_BEYOND = 10;
  localparam int CLASS_FIELD_OUT_OF_RANGE = 11;
  localparam int CLASS_MODE_ILLEGAL = 12;
  localparam int CLASS_SAM_ILLEGAL = 13;
  localparam int CLASS_TWO_BITS_FIELD = 14;
  localparam int CLASS_TWO_BITS_DERIVED = 15;
  localparam int CLASS_LONGEST_LEGAL = 16;
  localparam int CLASS_SHORTEST_LEGAL = 17;
  localparam int CLASS_FIELD_PARITY_FLIP = 18;
  localparam int CLASS_DERIVED_PARITY_FLIP = 19;
  localparam int CLASS_SHADOW_FLIP = 20;
  localparam int CLASS_SHADOW_MODE_ILLEGAL = 21;
  localparam int CLASS_SHADOW_PARITY_FLIP = 22;
  localparam int CLASS_SHADOW_TWO_BITS = 23;
  localparam int NUM_CLASSES = 24;
  localparam int FIRST_SHADOW_CLASS = CLASS_SHADOW_FLIP;
  localparam string CLASS_NAME[NUM_CLASSES] = '{
      "sp_beyond_end",
      "ps1_beyond_end",
      "sam_beyond_end",
      "bit_last_short",
      "bit_last_huge",
      "sp_in_sync_seg",
      "prescaler_zero_field",
      "prescaler_zero_derived",
      "prescaler_oversized",
      "sjw_above_phase_seg2",
      "sjw_clks_beyond",
      "field_out_of_range",
      "mode_illegal",
      "sam_illegal",
      "two_bits_field",
      "two_bits_derived",
      "longest_legal_set",
      "shortest_legal_set",
      "field_parity_flip",
      "derived_parity_flip",
      "shadow_flip",
      "shadow_mode_illegal",
      "shadow_parity_flip",
      "shadow_two_bits"
  };

  logic clk;
  logic rst_n;

  // Bench-driven inputs
  logic rx_pin;
  logic tx_bit;
  logic tx_enable;
  logic spi_busy;
  logic wr_apply;
  logic [ADDR_W-1:0] wr_addr;
  logic [3:0] wr_count;
  logic [8*SPI_MAX_BYTES_LIMIT-1:0] wr_data;

  // Between the units
  timing_t shadow;
  mode_cfg_t shadow_mode;
  logic [FIELD_PARITY_W-1:0] shadow_parity;
  logic shadow_written;
  timing_t active;
  mode_cfg_t active_mode;
  timing_derived_t derived;
  op_mode_e active_op_mode;
  logic active_sam;
  timing_derived_t run_derived;
  op_mode_e run_mode;
  logic run_sam;
  logic cfg_pending;
  logic shadow_valid;
  logic commit;
  logic refused;
  logic fail_silent;
  logic config_fault_set;
  logic config_fault;
  logic rx_level;
  logic rx_fall;
  logic rx_pending;
  sync_action_e action;
  logic hard_sync;
  logic resync;
  logic limited;
  logic phase_valid;
  logic [PHASE_W-1:0] phase_error;
  logic [POS_W-1:0] position;
  segment_e segment;
  logic sample_now;
  logic sample_value;
  logic bit_end;
  logic tx_point;
  logic sample_point;
  logic sampled_bit;
  logic hs_enable;
  logic bus_idle;
  logic dom_timeout;
  logic dom_timeout_set;
  logic can_tx;
  logic tx_level;
  logic bit_error;
  logic tx_timeout_set;
  logic tx_released;
  logic loop_valid;
  logic [LOOP_DELAY_W-1:0] loop_delay;
  logic loop_late;
  logic [DATA_W-1:0] rd_data;
  logic spi_crc_enable;
  logic irq;

  olive_sync_regs #(
      .PRESCALER (DEFAULT_PRESCALER),
      .PROP_SEG  (DEFAULT_PROP_SEG),
      .PHASE_SEG1(DEFAULT_PHASE_SEG1),
      .PHASE_SEG2(DEFAULT_PHASE_SEG2),
      .SJW       (DEFAULT_SJW)
  ) u_regs (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_wr_apply           (wr_apply),
      .i_wr_addr            (wr_addr),
      .i_wr_count           (wr_count),
      .i_wr_data            (wr_data),
      .i_rd_addr            (ADDR_ID),
      .i_rd_snapshot        (1'b0),
      .i_spi_crc_error      (1'b0),
      .o_rd_data            (rd_data),
      .i_bus_idle           (bus_idle),
      .i_hs_enable          (hs_enable),
      .i_shadow_pending     (cfg_pending),
      .i_shadow_valid       (shadow_valid),
      .i_bus_dom_timeout    (dom_timeout),
      .i_tx_released        (tx_released),
      .i_segment            (segment),
      .i_fail_silent        (fail_silent),
      .i_bit_error          (bit_error),
      .i_bus_dom_timeout_set(dom_timeout_set),
      .i_tx_timeout_set     (tx_timeout_set),
      .i_cfg_refused        (refused),
      .i_cfg_commit         (commit),
      .i_spi_drop           (1'b0),
      .i_resync_limited     (limited),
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
      .PRESCALER (DEFAULT_PRESCALER),
      .PROP_SEG  (DEFAULT_PROP_SEG),
      .PHASE_SEG1(DEFAULT_PHASE_SEG1),
      .PHASE_SEG2(DEFAULT_PHASE_SEG2),
      .SJW       (DEFAULT_SJW)
  ) u_cfg (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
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
      .o_mode            (active_op_mode),
      .o_sam             (active_sam),
      .o_derived         (derived),
      .o_pending         (cfg_pending),
      .o_shadow_valid    (shadow_valid),
      .o_commit          (commit),
      .o_refused         (refused),
      .o_fail_silent     (fail_silent),
      .o_config_fault_set(config_fault_set),
      .o_config_fault    (config_fault),
      .o_run_derived     (run_derived),
      .o_run_mode        (run_mode),
      .o_run_sam         (run_sam)
  );

  olive_sync_rx_filter u_rx_filter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_sync     (rx_pin),
      .i_tx_level    (tx_level),
      .i_loopback    (run_mode == MODE_LOOPBACK_INTERNAL),
      .i_prescaler   (run_derived.prescaler),
      .i_config_fault(config_fault),
      .o_rx_level    (rx_level),
      .o_rx_fall     (rx_fall),
      .o_pending     (rx_pending)
  );

  olive_sync_resync u_resync (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_fall     (rx_fall),
      .i_position    (position),
      .i_segment     (segment),
      .i_prev_sample (sampled_bit),
      .i_sample_now  (sample_now),
      .i_hs_enable   (hs_enable),
      .i_tx_dominant (tx_level == DOMINANT),
      .i_derived     (run_derived),
      .i_config_fault(config_fault),
      .o_action      (action),
      .o_hard_sync   (hard_sync),
      .o_resync      (resync),
      .o_limited     (limited),
      .o_phase_valid (phase_valid),
      .o_phase_error (phase_error)
  );

  olive_sync_seg_fsm u_seg_fsm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT)
  ) u_bus_mon (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sample_now     (sample_now),
      .i_sample_value   (sample_value),
      .i_rx_level       (rx_level),
      .o_hs_enable      (hs_enable),
      .o_bus_idle       (bus_idle),
      .o_dom_timeout    (dom_timeout),
      .o_dom_timeout_set(dom_timeout_set)
  );

  olive_sync_tx_ctrl #(
      .DOM_TIMEOUT_CLKS(DOM_TIMEOUT)
  ) u_tx_ctrl (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tx_point      (tx_point),
      .i_tx_bit        (tx_bit),
      .i_tx_enable     (tx_enable),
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

  // ---------------------------------------------------------------------------------------------
  // Upsets: the flagged flops forced to the bench's values for one clock, then released; they
  // keep those values, as flops hit by single-event upsets do
  // ---------------------------------------------------------------------------------------------
  logic inject_force = 1'b0;
  bit inject_flop[NUM_FLOPS];
  timing_t inject_active;
  mode_cfg_t inject_active_mode;
  logic [FIELD_PARITY_W-1:0] inject_field_parity;
  timing_derived_t inject_derived;
  logic [DERIVED_PARITY_W-1:0] inject_derived_parity;
  timing_t inject_shadow;
  mode_cfg_t inject_shadow_mode;
  logic [FIELD_PARITY_W-1:0] inject_shadow_parity;

  always @(inject_force) begin
    if (inject_force) begin
      if (inject_flop[FLOP_ACTIVE]) force u_cfg.active_r = inject_active;
      if (inject_flop[FLOP_ACTIVE_MODE]) force u_cfg.active_mode_r = inject_active_mode;
      if (inject_flop[FLOP_FIELD_PARITY]) force u_cfg.field_parity_r = inject_field_parity;
      if (inject_flop[FLOP_DERIVED]) force u_cfg.derived_r = inject_derived;
      if (inject_flop[FLOP_DERIVED_PARITY]) force u_cfg.derived_parity_r = inject_derived_parity;
      if (inject_flop[FLOP_SHADOW]) force u_regs.shadow_r = inject_shadow;
      if (inject_flop[FLOP_SHADOW_MODE]) force u_regs.shadow_mode_r = inject_shadow_mode;
      if (inject_flop[FLOP_SHADOW_PARITY]) force u_regs.shadow_parity_r = inject_shadow_parity;
    end else begin
      if (inject_flop[FLOP_ACTIVE]) release u_cfg.active_r;
      if (inject_flop[FLOP_ACTIVE_MODE]) release u_cfg.active_mode_r;
      if (inject_flop[FLOP_FIELD_PARITY]) release u_cfg.field_parity_r;
      if (inject_flop[FLOP_DERIVED]) release u_cfg.derived_r;
      if (inject_flop[FLOP_DERIVED_PARITY]) release u_cfg.derived_parity_r;
      if (inject_flop[FLOP_SHADOW]) release u_regs.shadow_r;
      if (inject_flop[FLOP_SHADOW_MODE]) release u_regs.shadow_mode_r;
      if (inject_flop[FLOP_SHADOW_PARITY]) release u_regs.shadow_parity_r;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model: what the protected flops hold, fail-silent, the set in use, and the bits
  // ---------------------------------------------------------------------------------------------
  timing_t m_active;
  mode_cfg_t m_active_mode;
  logic [FIELD_PARITY_W-1:0] m_field_parity;
  timing_derived_t m_derived;
  logic [DERIVED_PARITY_W-1:0] m_derived_parity;
  timing_t m_shadow;
  mode_cfg_t m_shadow_mode;
  logic [FIELD_PARITY_W-1:0] m_shadow_parity;
  bit m_pending;
  bit m_fail_silent;
  bit m_fault_set;
  bit prev_fault_now;  // a configuration fault now in the clock that has just ended
  bit prev_fail_silent;
  bit rst_at_edge;  // reset as the edge that started this clock took it
  longint clock_count;
  longint use_change_clock;  // first clock in which the set in use is the current one
  timing_derived_t m_use_derived;
  longint last_tx_point_clock;  // -1: none since reset
  longint last_sample_offset;  // clocks from the bit's o_tx_point to its o_sample_point
  int samples_in_bit;
  int samples_since_reset;
  longint write_clock;  // clock of the latest shadow write, -1 for none
  longint loopback_clock;  // latest clock with internal loopback in use, -1 for none
  longint end_due_clock;  // clock of the transmit point a bit end must give, -1 for none
  bit checking;
  bit cfg_assertions_off;  // an undetected upset holds the active flops

  int errors;
  int cases;
  int classes_injected;
  int class_runs;
  int random_upsets;
  int recovered_by_commit;
  int recovered_by_reset;
  int undetected_upsets;
  int detected_upsets;
  int refused_shadow_commits;
  int longest_bit_seen;
  int bits_checked;
  int default_bits_seen;
  int pin_recessive_clocks;
  int bounded_ends_checked;
  int class_done[NUM_CLASSES];

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS)
      $display("ERROR t=%0t clock=%0d %s", $realtime, clock_count, what);
  endtask

  function automatic timing_derived_t default_derived();
    return model_derive(param_set(0));
  endfunction

  function automatic bit model_fault_now_active();
    return model_fault_now(m_active, m_active_mode, m_field_parity, m_derived, m_derived_parity);
  endfunction

  function automatic timing_derived_t model_use_derived();
    return m_fail_silent ? default_derived() : m_derived;
  endfunction

  task automatic model_reset();
    m_active = param_set(0);
    m_active_mode = MODE_CFG_RESET;
    m_field_parity = model_fields_parity(m_active, m_active_mode);
    m_derived = model_derive(m_active);
    m_derived_parity = model_derived_parity(m_derived);
    m_shadow = m_active;
    m_shadow_mode = m_active_mode;
    m_shadow_parity = m_field_parity;
    m_pending = 1'b0;
    m_fail_silent = 1'b0;
    m_fault_set = 1'b0;
    last_tx_point_clock = -1;
    samples_in_bit = 0;
    samples_since_reset = 0;
    write_clock = -1;
    loopback_clock = -1;
    end_due_clock = -1;
  endtask

  // After each edge: reset, the commit strobes of the edge, and fail-silent from the fault now
  // of the clock that has just ended
  task automatic model_edge();
    bit accepted;
    accepted = 1'b0;
    if (!rst_at_edge) begin
      model_reset();
    end else begin
      if (commit || refused) begin
        cases++;
        if (!m_pending) report_error("commit strobe without a pending shadow write");
        else if (commit !== model_accepts(m_shadow, m_shadow_mode, m_shadow_parity)) begin
          report_error($sformatf(
                       "shadow %s %s parity %b %s",
                       timing_text(
                           m_shadow
                       ),
                       mode_text(
                           m_shadow_mode
                       ),
                       m_shadow_parity,
                       commit ? "accepted, the model refuses it" : "refused, the model accepts it"
                       ));
        end
        if (commit && refused) report_error("o_commit and o_refused together");
        m_pending = 1'b0;
        if (refused) refused_shadow_commits++;
        if (commit) begin
          accepted = 1'b1;
          m_active = m_shadow;
          m_active_mode = m_shadow_mode;
          m_field_parity = m_shadow_parity;
          m_derived = model_derive(m_shadow);
          m_derived_parity = model_derived_parity(m_derived);
        end
      end
      if (accepted) begin
        m_fault_set   = 1'b0;
        m_fail_silent = 1'b0;
      end else begin
        m_fault_set = prev_fault_now && !m_fail_silent;
        if (prev_fault_now) m_fail_silent = 1'b1;
      end
    end
    note_use_change();
  endtask

  task automatic note_use_change();
    if (model_use_derived() != m_use_derived) begin
      m_use_derived = model_use_derived();
      use_change_clock = clock_count;
    end
  endtask

  // In the middle of every clock, with every output settled
  task automatic check_clock();
    bit fault_now;
    timing_derived_t use_derived;
    if (!checking) return;
    cases++;
    fault_now   = model_fault_now_active();
    use_derived = model_use_derived();
    if (rst_at_edge && $isunknown(
            {config_fault, fail_silent, config_fault_set, can_tx, tx_point, sample_point, bus_idle}
        )) begin
      report_error("unknown bits on the fault, pin, strobe or idle outputs");
    end
    if (rst_at_edge) begin
      if (config_fault !== (fault_now || m_fail_silent)) begin
        report_error($sformatf(
                     "o_config_fault %b expected %b (fault now %0b, fail-silent %0b) active %s %s",
                     config_fault,
                     fault_now || m_fail_silent,
                     fault_now,
                     m_fail_silent,
                     timing_text(
                         m_active
                     ),
                     derived_text(
                         m_derived
                     )
                     ));
      end
      if (fail_silent !== m_fail_silent) begin
        report_error($sformatf("o_fail_silent %b expected %b", fail_silent, m_fail_silent));
      end
      if (config_fault_set !== m_fault_set) begin
        report_error($sformatf("o_config_fault_set %b expected %b", config_fault_set, m_fault_set));
      end
      if (run_derived !== use_derived) begin
        report_error($sformatf(
                     "o_run_derived %s expected %s (fail-silent %0b)",
                     derived_text(
                         run_derived
                     ),
                     derived_text(
                         use_derived
                     ),
                     m_fail_silent
                     ));
      end
      if (m_fail_silent && ((run_mode !== MODE_NORMAL) || (run_sam !== 1'b0))) begin
        report_error($sformatf("mode %0d SAM %b in use on the default set", run_mode, run_sam));
      end
      if (!m_fail_silent && ((run_mode !== op_mode_e'(m_active_mode.mode[1:0]))
                             || (run_sam !== m_active_mode.sam[0]))) begin
        report_error($sformatf(
                     "mode %0d SAM %b in use, the active flops hold %s",
                     run_mode,
                     run_sam,
                     mode_text(
                         m_active_mode
                     )
                     ));
      end
      // The pin is recessive from the second clock of the fault on
      if (prev_fail_silent && m_fail_silent) begin
        pin_recessive_clocks++;
        if (can_tx !== RECESSIVE) report_error("o_can_tx dominant while fail-silent");
      end
    end
    check_bits(use_derived);
    prev_fault_now   = rst_at_edge && fault_now;
    prev_fail_silent = rst_at_edge && m_fail_silent;
  endtask

  // Transmit and sample points alternate; every bit ends within the longest legal bit; a bit run
  // wholly on one set in use has its length and its sample point; the idle count runs
  task automatic check_bits(input timing_derived_t use_derived);
    longint length;
    longint bit_position;
    bit loopback_recent;
    if (!rst_at_edge) return;
    loopback_recent = (loopback_clock >= 0)
        && (clock_count - loopback_clock <= 2 * LONGEST_BIT_CLOCKS);
    // A bit end found by the bounded compares shows as the next transmit point two clocks later
    if (end_due_clock == clock_count) begin
      cases++;
      if ((tx_point !== 1'b1) && !loopback_recent) begin
        report_error("no bit end at a position at or beyond bit_last of the set in use");
      end
      end_due_clock = -1;
    end
    // Internal loopback in use (an undetected upset of the mode) feeds the transmit level to
    // the receive path: its edges synchronize and its dominant samples clear the idle count
    if (run_mode == MODE_LOOPBACK_INTERNAL) begin
      loopback_clock   = clock_count;
      use_change_clock = clock_count;
    end
    if (sample_point === 1'b1) begin
      samples_in_bit++;
      samples_since_reset++;
      if (last_tx_point_clock >= 0) last_sample_offset = clock_count - last_tx_point_clock;
      if (sampled_bit !== RECESSIVE) begin
        samples_since_reset = 0;
        if ((loopback_clock < 0) || (clock_count - loopback_clock > 2 * LONGEST_BIT_CLOCKS)) begin
          report_error("a dominant sample on a recessive bus");
        end
      end
    end
    if ((samples_since_reset >= BUS_IDLE_SAMPLES) && (bus_idle !== 1'b1)) begin
      report_error($sformatf("no bus idle after %0d recessive samples", samples_since_reset));
    end
    if (tx_point === 1'b1) begin
      if (last_tx_point_clock >= 0) begin
        length = clock_count - last_tx_point_clock;
        cases++;
        if (length > longest_bit_seen) longest_bit_seen = int'(length);
        if (length > LONGEST_BIT_CLOCKS) begin
          report_error(
              $sformatf(
              "a bit of %0d clocks, beyond the longest legal bit of %0d", length, LONGEST_BIT_CLOCKS
              ));
        end
        // The bit's first clock (position 0) is the clock before its transmit point. A bit in
        // which the set in use changed may end at once or sample twice; the others are exact
        if (use_change_clock <= last_tx_point_clock - 1) begin
          bits_checked++;
          if (samples_in_bit != 1) begin
            report_error($sformatf(
                         "%0d sample points in a bit of %0d clocks", samples_in_bit, length));
          end
          if (m_fail_silent) default_bits_seen++;
          if (length != longint'(use_derived.bit_last) + 1) begin
            report_error($sformatf(
                         "a bit of %0d clocks on %s, expected %0d",
                         length,
                         derived_text(
                             use_derived
                         ),
                         use_derived.bit_last + 1
                         ));
          end
          if ((samples_in_bit == 1) && (last_sample_offset != longint'(use_derived.sp_pos))) begin
            report_error($sformatf(
                         "sample point %0d clocks after the transmit point, expected %0d",
                         last_sample_offset,
                         use_derived.sp_pos
                         ));
          end
        end
      end
      last_tx_point_clock = clock_count;
      samples_in_bit = 0;
      end_due_clock = -1;
    end else if ((last_tx_point_clock >= 0)
                 && (clock_count - last_tx_point_clock > LONGEST_BIT_CLOCKS)) begin
      report_error("no bit end within the longest legal bit");
      last_tx_point_clock = clock_count;  // one report per missing bit end
    end
    // The bounded compares of the set in use in this clock: a position at or beyond its bit_last,
    // or at the last position of the longest legal bit, ends the bit in this clock
    if ((last_tx_point_clock >= 0) && (end_due_clock < 0)) begin
      bit_position = clock_count - (last_tx_point_clock - 1);
      if ((bit_position >= longint'(use_derived.bit_last)) || (bit_position >= LONGEST_BIT_LAST))
      begin
        end_due_clock = clock_count + 2;
        bounded_ends_checked++;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = !clk;
  end

  always @(posedge clk) begin
    rst_at_edge = rst_n;
    clock_count++;
    #(MODEL_AFTER_NS);
    if (checking) model_edge();
  end

  always @(negedge clk) check_clock();

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  task automatic cycle();
    @(posedge clk);
    #(STIMULUS_AFTER_NS);
    // The transmitter asks for random bits, recessive when the receive path would see them
    tx_bit = (run_mode == MODE_LOOPBACK_INTERNAL) ? RECESSIVE : logic'($urandom_range(0, 1));
  endtask

  task automatic run_clocks(input longint count);
    for (longint index = 0; index < count; index++) cycle();
  endtask

  task automatic wait_bits(input int count);
    int seen;
    seen = 0;
    for (
        longint index = 0;
        (index < longint'(count) * LONGEST_BIT_CLOCKS + 4) && (seen < count);
        index++
    ) begin
      cycle();
      if (tx_point === 1'b1) seen++;
    end
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    run_clocks(clocks);
    rst_n = 1'b1;
    cycle();
    assertions_back_on();
  endtask

  // After a commit or a reset the active flops hold an accepted set again
  task automatic assertions_back_on();
    if (!cfg_assertions_off) return;
    $asserton(0, tb_cfg_upset.u_cfg);
    cfg_assertions_off = 1'b0;
  endtask

  // A write frame of the register port: the shadow bytes from first_index on, applied in one
  // clock with the port busy
  task automatic write_shadow_bytes(input timing_t timing, input mode_cfg_t mode_cfg,
                                    input int first_index, input int count);
    logic [DATA_W-1:0] bytes[NUM_SHADOW_BYTES];
    bytes = '{
        timing.prescaler,
        timing.prop_seg,
        timing.phase_seg1,
        timing.phase_seg2,
        timing.sjw,
        mode_cfg.mode,
        mode_cfg.sam
    };
    wr_data = '0;
    for (int index = 0; index < count; index++) begin
      wr_data[BYTE_BITS*index+:BYTE_BITS] = bytes[first_index+index];
    end
    wr_addr  = ADDR_SHADOW_PRESCALER + ADDR_W'(first_index);
    wr_count = 4'(count);
    wr_apply = 1'b1;
    spi_busy = 1'b1;
    cycle();
    wr_apply = 1'b0;
    cycle();
    spi_busy = 1'b0;
    // The model's shadow: the bytes and the parity of each byte written
    for (int index = first_index; index < first_index + count; index++) begin
      case (index)
        0: m_shadow.prescaler = bytes[index];
        1: m_shadow.prop_seg = bytes[index];
        2: m_shadow.phase_seg1 = bytes[index];
        3: m_shadow.phase_seg2 = bytes[index];
        4: m_shadow.sjw = bytes[index];
        5: m_shadow_mode.mode = bytes[index];
        default: m_shadow_mode.sam = bytes[index];
      endcase
      m_shadow_parity[index] = odd_parity(32'(bytes[index]));
    end
    m_pending   = 1'b1;
    write_clock = clock_count;
  endtask

  // Write a whole set and wait for its commit; 1 when it came within the limit
  task automatic write_and_commit(input timing_t timing, input mode_cfg_t mode_cfg,
                                  output bit committed);
    committed = 1'b0;
    write_shadow_bytes(timing, mode_cfg, 0, NUM_SHADOW_BYTES);
    for (int index = 0; (index < REPAIR_LIMIT_CLOCKS) && !committed; index++) begin
      cycle();
      if ((commit === 1'b1) || (refused === 1'b1)) committed = 1'b1;
    end
  endtask

  // A repair set: mostly short bits, sometimes any legal set; never internal loopback, whose
  // transmit level would reach the receive path
  function automatic timing_t repair_set();
    timing_t timing;
    timing = random_legal_set();
    if ($urandom_range(0, 3) != 0) timing.prescaler = FIELD_W'($urandom_range(1, 12));
    return timing;
  endfunction

  function automatic mode_cfg_t repair_mode();
    mode_cfg_t mode_cfg;
    mode_cfg = random_legal_mode();
    if (mode_cfg.mode == FIELD_W'(MODE_LOOPBACK_INTERNAL)) mode_cfg.mode = FIELD_W'(MODE_NORMAL);
    return mode_cfg;
  endfunction

  // The flagged flops take the inject values between two edges; the model takes them too
  task automatic inject();
    inject_force = 1'b1;
    if (inject_flop[FLOP_ACTIVE]) m_active = inject_active;
    if (inject_flop[FLOP_ACTIVE_MODE]) m_active_mode = inject_active_mode;
    if (inject_flop[FLOP_FIELD_PARITY]) m_field_parity = inject_field_parity;
    if (inject_flop[FLOP_DERIVED]) m_derived = inject_derived;
    if (inject_flop[FLOP_DERIVED_PARITY]) m_derived_parity = inject_derived_parity;
    if (inject_flop[FLOP_SHADOW]) m_shadow = inject_shadow;
    if (inject_flop[FLOP_SHADOW_MODE]) m_shadow_mode = inject_shadow_mode;
    if (inject_flop[FLOP_SHADOW_PARITY]) m_shadow_parity = inject_shadow_parity;
    note_use_change();
    if (model_fault_now_active()) begin
      detected_upsets++;
    end else begin
      undetected_upsets++;
      // cfg's own checks of an intact active set cannot hold for an upset it cannot see: off
      // until the repairing commit
      if (inject_flop[FLOP_ACTIVE] || inject_flop[FLOP_ACTIVE_MODE] || inject_flop[FLOP_DERIVED])
      begin
        $assertoff(0, tb_cfg_upset.u_cfg);
        cfg_assertions_off = 1'b1;
      end
    end
    cycle();
    inject_force = 1'b0;  // the flags stay until the release has been made
  endtask

  // The inject values start from what the flops hold now
  task automatic inject_from_model();
    inject_active = m_active;
    inject_active_mode = m_active_mode;
    inject_field_parity = m_field_parity;
    inject_derived = m_derived;
    inject_derived_parity = m_derived_parity;
    inject_shadow = m_shadow;
    inject_shadow_mode = m_shadow_mode;
    inject_shadow_parity = m_shadow_parity;
    for (int flop = 0; flop < NUM_FLOPS; flop++) inject_flop[flop] = 1'b0;
  endtask

  // With keep_parity the parity flops are forced as well, to the parity of the new values, so
  // that only the plausibility check can see the upset
  task automatic keep_parity_of_active(input bit keep_parity);
    if (!keep_parity) return;
    inject_field_parity = model_fields_parity(inject_active, inject_active_mode);
    inject_derived_parity = model_derived_parity(inject_derived);
    inject_flop[FLOP_FIELD_PARITY] = 1'b1;
    inject_flop[FLOP_DERIVED_PARITY] = 1'b1;
  endtask

  // Two bits of an 8-bit value flipped: the parity is kept
  function automatic logic [FIELD_W-1:0] two_bits_flipped(input logic [FIELD_W-1:0] value,
                                                          input int first, input int second);
    return value ^ (FIELD_W'(1) << first) ^ (FIELD_W'(1) << second);
  endfunction

  task automatic prepare_class(input int class_id, input bit keep_parity_wanted);
    timing_derived_t base;
    bit keep_parity;
    int prescaler_clks;
    int tries;
    int value_index;
    int first;
    int second;
    logic [POS_W-1:0] position_value;
    inject_from_model();
    keep_parity = keep_parity_wanted;
    base = m_derived;
    prescaler_clks = int'(base.prescaler);
    case (class_id)
      CLASS_SP_BEYOND_END: begin
        inject_derived.sp_pos = POS_W'(int'(base.bit_last) + int'($urandom_range(1, 200)));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_PS1_BEYOND_END: begin
        inject_derived.ps1_start  = POS_W'(int'(base.bit_last) + int'($urandom_range(1, 200)));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_SAM_BEYOND_END: begin
        inject_derived.sam_first_pos = POS_W'(int'(base.bit_last) + int'($urandom_range(1, 99)));
        inject_derived.sam_second_pos = inject_derived.sam_first_pos + POS_W'(prescaler_clks);
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_BIT_LAST_SHORT: begin
        inject_derived.bit_last   = POS_W'($urandom_range(0, int'(base.sp_pos) - 1));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_BIT_LAST_HUGE: begin
        inject_derived.bit_last = ($urandom_range(0, 1) == 0) ? '1 :
            POS_W'($urandom_range(LONGEST_BIT_CLOCKS, (1 << POS_W) - 1));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_SP_IN_SYNC: begin
        inject_derived.sp_pos = POS_W'($urandom_range(0, prescaler_clks));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_PRESCALER_ZERO_FIELD: begin
        inject_active.prescaler  = '0;
        inject_flop[FLOP_ACTIVE] = 1'b1;
      end
      CLASS_PRESCALER_ZERO_DERIVED: begin
        inject_derived.prescaler  = '0;
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_PRESCALER_OVERSIZED: begin
        // A quantum longer than the bit, in the field and the derived value alike
        inject_derived.prescaler = FIELD_W'((prescaler_clks == PRESCALER_MAX) ? PRESCALER_MAX - 1 :
                                            PRESCALER_MAX);
        inject_active.prescaler = inject_derived.prescaler;
        inject_flop[FLOP_DERIVED] = 1'b1;
        inject_flop[FLOP_ACTIVE] = 1'b1;
      end
      CLASS_SJW_ABOVE_PS2: begin
        inject_active.sjw = m_active.phase_seg2 + FIELD_W'($urandom_range(1, 3));
        inject_flop[FLOP_ACTIVE] = 1'b1;
      end
      CLASS_SJW_CLKS_BEYOND: begin
        inject_derived.sjw_clks = POS_W'(int'(base.bit_last) + 2 - int'(base.sp_pos) + int'(
            $urandom_range(0, 40)));
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_FIELD_OUT_OF_RANGE: begin
        case ($urandom_range(
            0, 4
        ))
          0: inject_active.prop_seg = FIELD_W'($urandom_range(PROP_SEG_MAX + 1, FIELD_MAX_VALUE));
          1:
          inject_active.phase_seg1 = ($urandom_range(0, 1) == 0) ? '0 :
              FIELD_W'(PHASE_SEG1_MAX + 1);
          2: inject_active.phase_seg2 = FIELD_W'($urandom_range(0, 1));
          3: inject_active.sjw = '0;
          default: inject_active.phase_seg2 = FIELD_W'($urandom_range(17, FIELD_MAX_VALUE));
        endcase
        inject_flop[FLOP_ACTIVE] = 1'b1;
      end
      CLASS_MODE_ILLEGAL: begin
        inject_active_mode.mode = FIELD_W'($urandom_range(MODE_MAX + 1, FIELD_MAX_VALUE));
        inject_flop[FLOP_ACTIVE_MODE] = 1'b1;
      end
      CLASS_SAM_ILLEGAL: begin
        inject_active_mode.sam = FIELD_W'($urandom_range(SAM_MAX + 1, FIELD_MAX_VALUE));
        inject_flop[FLOP_ACTIVE_MODE] = 1'b1;
      end
      CLASS_TWO_BITS_FIELD: begin
        // Two bits of one field: the parity holds, the value leaves the legal set
        for (tries = 0; tries < 200; tries++) begin
          inject_active = m_active;
          inject_active_mode = m_active_mode;
          value_index = int'($urandom_range(0, 6));
          first = int'($urandom_range(0, FIELD_W - 1));
          second = (first + int'($urandom_range(1, FIELD_W - 1))) % FIELD_W;
          case (value_index)
            0: inject_active.prescaler = two_bits_flipped(m_active.prescaler, first, second);
            1: inject_active.prop_seg = two_bits_flipped(m_active.prop_seg, first, second);
            2: inject_active.phase_seg1 = two_bits_flipped(m_active.phase_seg1, first, second);
            3: inject_active.phase_seg2 = two_bits_flipped(m_active.phase_seg2, first, second);
            4: inject_active.sjw = two_bits_flipped(m_active.sjw, first, second);
            5: inject_active_mode.mode = two_bits_flipped(m_active_mode.mode, first, second);
            default: inject_active_mode.sam = two_bits_flipped(m_active_mode.sam, first, second);
          endcase
          if (!model_legal(inject_active) || !model_mode_legal(inject_active_mode)) break;
        end
        inject_flop[FLOP_ACTIVE] = 1'b1;
        inject_flop[FLOP_ACTIVE_MODE] = 1'b1;
      end
      CLASS_TWO_BITS_DERIVED: begin
        // Two bits of one position: the parity holds, a relation breaks
        for (tries = 0; tries < 200; tries++) begin
          inject_derived = m_derived;
          first = int'($urandom_range(0, POS_W - 1));
          second = (first + int'($urandom_range(1, POS_W - 1))) % POS_W;
          position_value = (POS_W'(1) << first) | (POS_W'(1) << second);
          case ($urandom_range(
              0, 5
          ))
            0: inject_derived.ps1_start ^= position_value;
            1: inject_derived.sp_pos ^= position_value;
            2: inject_derived.bit_last ^= position_value;
            3: inject_derived.sjw_clks ^= position_value;
            4: inject_derived.sam_first_pos ^= position_value;
            default: inject_derived.sam_second_pos ^= position_value;
          endcase
          if (!model_plausible(m_active, m_active_mode, inject_derived)) break;
        end
        inject_flop[FLOP_DERIVED] = 1'b1;
      end
      CLASS_LONGEST_LEGAL, CLASS_SHORTEST_LEGAL: begin
        // A legal set with its own parity and derived values: nothing can see it
        inject_active = (class_id == CLASS_LONGEST_LEGAL) ?
            timing_from_ints(PRESCALER_MAX, PROP_SEG_MAX, PHASE_SEG1_MAX, PHASE_SEG2_MAX, SJW_MAX) :
            timing_from_ints(PRESCALER_MIN, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, SJW_MIN);
        inject_active_mode = MODE_CFG_RESET;
        inject_derived = model_derive(inject_active);
        for (int flop = FLOP_ACTIVE; flop <= FLOP_DERIVED_PARITY; flop++) inject_flop[flop] = 1'b1;
        keep_parity = 1'b1;
      end
      CLASS_FIELD_PARITY_FLIP: begin
        inject_field_parity[$urandom_range(0, FIELD_PARITY_W-1)] ^= 1'b1;
        inject_flop[FLOP_FIELD_PARITY] = 1'b1;
        keep_parity = 1'b0;
      end
      CLASS_DERIVED_PARITY_FLIP: begin
        inject_derived_parity[$urandom_range(0, DERIVED_PARITY_W-1)] ^= 1'b1;
        inject_flop[FLOP_DERIVED_PARITY] = 1'b1;
        keep_parity = 1'b0;
      end
      CLASS_SHADOW_FLIP: begin
        inject_shadow[$urandom_range(0, $bits(timing_t)-1)] ^= 1'b1;
        inject_flop[FLOP_SHADOW] = 1'b1;
      end
      CLASS_SHADOW_MODE_ILLEGAL: begin
        // An illegal mode code whose stored parity matches: the range check refuses it
        inject_shadow_mode.mode = FIELD_W'($urandom_range(MODE_MAX + 1, FIELD_MAX_VALUE));
        inject_shadow_parity[PARITY_MODE] = odd_parity(32'(inject_shadow_mode.mode));
        inject_flop[FLOP_SHADOW_MODE] = 1'b1;
        inject_flop[FLOP_SHADOW_PARITY] = 1'b1;
      end
      CLASS_SHADOW_PARITY_FLIP: begin
        inject_shadow_parity[$urandom_range(0, FIELD_PARITY_W-1)] ^= 1'b1;
        inject_flop[FLOP_SHADOW_PARITY] = 1'b1;
      end
      default: begin
        // Shadow, two bits of one timing field: parity holds, the set is illegal
        for (tries = 0; tries < 200; tries++) begin
          inject_shadow = m_shadow;
          first = int'($urandom_range(0, FIELD_W - 1));
          second = (first + int'($urandom_range(1, FIELD_W - 1))) % FIELD_W;
          case ($urandom_range(
              0, 4
          ))
            0: inject_shadow.prescaler = two_bits_flipped(m_shadow.prescaler, first, second);
            1: inject_shadow.prop_seg = two_bits_flipped(m_shadow.prop_seg, first, second);
            2: inject_shadow.phase_seg1 = two_bits_flipped(m_shadow.phase_seg1, first, second);
            3: inject_shadow.phase_seg2 = two_bits_flipped(m_shadow.phase_seg2, first, second);
            default: inject_shadow.sjw = two_bits_flipped(m_shadow.sjw, first, second);
          endcase
          if (!model_legal(inject_shadow)) break;
        end
        inject_flop[FLOP_SHADOW] = 1'b1;
      end
    endcase
    if (class_id < FIRST_SHADOW_CLASS) keep_parity_of_active(keep_parity);
  endtask

  // A healthy node on a committed set, a few bits into it
  task automatic settle_base();
    bit committed;
    if (m_fail_silent || model_fault_now_active()) apply_reset(2);
    if (samples_since_reset < BUS_IDLE_SAMPLES) wait_bits(BUS_IDLE_SAMPLES + 1);
    write_and_commit(($urandom_range(0, 2) == 0) ? param_set(0) : repair_set(), repair_mode(),
                     committed);
    if (!committed) report_error("the base set did not commit");
    wait_bits(2);
  endtask

  // After an upset: the node keeps running, then a good shadow set is written and commits at a
  // bit end; fail-silent clears and the new timing runs
  task automatic repair(input string what);
    bit committed;
    timing_t timing;
    mode_cfg_t mode_cfg;
    wait_bits(CHECK_BITS);
    timing   = repair_set();
    mode_cfg = repair_mode();
    write_and_commit(timing, mode_cfg, committed);
    cases++;
    if (!committed || (commit !== 1'b1)) begin
      report_error(
          $sformatf(
          "%s: no accepted commit within %0d clocks of the repair write", what, REPAIR_LIMIT_CLOCKS
          ));
      recovered_by_reset++;
      apply_reset(2);
      wait_bits(BUS_IDLE_SAMPLES + 1);
      return;
    end
    cycle();
    assertions_back_on();
    if ((fail_silent !== 1'b0) || (active !== timing)) begin
      report_error($sformatf(
                   "%s: the repairing commit left fail-silent %b active %s",
                   what,
                   fail_silent,
                   timing_text(
                       active
                   )
                   ));
      recovered_by_reset++;
      apply_reset(2);
      wait_bits(BUS_IDLE_SAMPLES + 1);
      return;
    end
    wait_bits(CHECK_BITS);
    recovered_by_commit++;
  endtask

  // One class: the base set, the upset at a random clock of a bit, the node watched, the repair
  task automatic run_class(input int class_id, input bit keep_parity);
    bit committed;
    settle_base();
    run_clocks(longint'($urandom_range(0, int'(m_derived.bit_last))));
    prepare_class(class_id, keep_parity);
    inject();
    class_runs++;
    if (!class_done[class_id]) begin
      class_done[class_id] = 1;
      classes_injected++;
    end
    if (class_id >= FIRST_SHADOW_CLASS) begin
      // A write of one other byte marks the shadow pending: the commit refuses the hit set
      write_shadow_bytes(m_shadow, m_shadow_mode, (class_id == CLASS_SHADOW_MODE_ILLEGAL) ? 6 : 5,
                         1);
      for (int index = 0; (index < REPAIR_LIMIT_CLOCKS) && m_pending; index++) cycle();
      cases++;
      if (m_pending) report_error($sformatf("%s: no commit decision", CLASS_NAME[class_id]));
      if (fail_silent !== 1'b0) report_error("a shadow upset made the node fail-silent");
    end
    repair(CLASS_NAME[class_id]);
  endtask

  // Random flips: one to three bits of one protected flop, at a random clock
  task automatic random_upset();
    int flop;
    int flips;
    logic [127:0] mask;
    settle_base();
    run_clocks(longint'($urandom_range(0, int'(m_derived.bit_last))));
    inject_from_model();
    flop  = int'($urandom_range(0, NUM_FLOPS - 1));
    flips = int'($urandom_range(1, 3));
    mask  = '0;
    for (int index = 0; index < flips; index++) begin
      mask[$urandom_range(0, FLOP_BITS[flop]-1)] = 1'b1;
    end
    case (flop)
      FLOP_ACTIVE: inject_active ^= mask[$bits(timing_t)-1:0];
      FLOP_ACTIVE_MODE: inject_active_mode ^= mask[$bits(mode_cfg_t)-1:0];
      FLOP_FIELD_PARITY: inject_field_parity ^= mask[FIELD_PARITY_W-1:0];
      FLOP_DERIVED: inject_derived ^= mask[$bits(timing_derived_t)-1:0];
      FLOP_DERIVED_PARITY: inject_derived_parity ^= mask[DERIVED_PARITY_W-1:0];
      FLOP_SHADOW: inject_shadow ^= mask[$bits(timing_t)-1:0];
      FLOP_SHADOW_MODE: inject_shadow_mode ^= mask[$bits(mode_cfg_t)-1:0];
      default: inject_shadow_parity ^= mask[FIELD_PARITY_W-1:0];
    endcase
    inject_flop[flop] = 1'b1;
    inject();
    random_upsets++;
    if (flop >= FLOP_SHADOW) begin
      write_shadow_bytes(m_shadow, m_shadow_mode, 6, 1);
      for (int index = 0; (index < REPAIR_LIMIT_CLOCKS) && m_pending; index++) cycle();
    end
    repair($sformatf("random flips %h of %s", mask, FLOP_NAME[flop]));
  endtask

  // Reset while fail-silent clears it, as the specification says; not counted as a recovery
  task automatic test_reset_clears();
    for (int trial = 0; trial < 4; trial++) begin
      settle_base();
      prepare_class(CLASS_SP_BEYOND_END, trial % 2 == 0);
      inject();
      wait_bits(2);
      apply_reset(int'($urandom_range(1, 3)));
      cycle();
      cases++;
      if (fail_silent !== 1'b0) report_error("fail-silent after reset");
      wait_bits(BUS_IDLE_SAMPLES + 1);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    classes_injected = 0;
    class_runs = 0;
    random_upsets = 0;
    recovered_by_commit = 0;
    recovered_by_reset = 0;
    undetected_upsets = 0;
    detected_upsets = 0;
    refused_shadow_commits = 0;
    longest_bit_seen = 0;
    bits_checked = 0;
    default_bits_seen = 0;
    pin_recessive_clocks = 0;
    bounded_ends_checked = 0;
    foreach (class_done[index]) class_done[index] = 0;
    clock_count = 0;
    use_change_clock = 0;
    last_sample_offset = 0;
    prev_fault_now = 1'b0;
    prev_fail_silent = 1'b0;
    rx_pin = RECESSIVE;
    tx_bit = RECESSIVE;
    tx_enable = 1'b1;
    spi_busy = 1'b0;
    wr_apply = 1'b0;
    wr_addr = '0;
    wr_count = '0;
    wr_data = '0;
    for (int flop = 0; flop < NUM_FLOPS; flop++) inject_flop[flop] = 1'b0;
    model_reset();
    m_use_derived = model_use_derived();
    rst_n = 1'b0;  // reset from power-up; the flops start from random values
    checking = 1'b1;
    cfg_assertions_off = 1'b0;
    apply_reset(3 + int'($urandom_range(0, 2)));
    wait_bits(BUS_IDLE_SAMPLES + 1);
    for (int repeat_index = 0; repeat_index < CLASS_REPEATS; repeat_index++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        run_class(class_id, 1'b1);
        if (class_id < FIRST_SHADOW_CLASS) run_class(class_id, 1'b0);
      end
    end
    test_reset_clears();
    repeat (RANDOM_UPSETS) random_upset();
    wait_bits(2);
    $display("tb_cfg_upset: %0d class runs, %0d random upsets; %0d %s, %0d %s", class_runs,
             random_upsets, detected_upsets, "a configuration fault now", undetected_upsets,
             "none (shadow upsets, legal consistent sets, relations kept)");
    $display("FIGURE tb_cfg_upset classes_injected=%0d of %0d random_upsets=%0d", classes_injected,
             NUM_CLASSES, random_upsets);
    $display("FIGURE tb_cfg_upset recovered_by_commit=%0d of %0d", recovered_by_commit,
             class_runs + random_upsets);
    $display("FIGURE tb_cfg_upset recovered_by_reset=%0d target=0", recovered_by_reset);
    $display("FIGURE tb_cfg_upset longest_bit_seen=%0d clocks limit=%0d", longest_bit_seen,
             LONGEST_BIT_CLOCKS);
    $display("FIGURE tb_cfg_upset bits_checked=%0d default_bits=%0d pin_recessive_clocks=%0d",
             bits_checked, default_bits_seen, pin_recessive_clocks);
    $display("FIGURE tb_cfg_upset bit_ends_at_bounded_compare=%0d", bounded_ends_checked);
    $display("FIGURE tb_cfg_upset shadow_commits_refused=%0d", refused_shadow_commits);
    $display("RESULT tb_cfg_upset cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_cfg_upset: %0d errors", errors);
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_cfg_upset: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Transmit and sample points never together; fail-silent only with a configuration fault; the
  // pin never dominant in the second clock of fail-silent or later
  logic fail_silent_prev;
  always @(posedge clk) fail_silent_prev <= fail_silent;
  assert property (@(posedge clk) disable iff (!rst_n) !(tx_point && sample_point))
  else $error("o_tx_point and o_sample_point together");
  assert property (@(posedge clk) disable iff (!rst_n) fail_silent |-> config_fault)
  else $error("o_fail_silent without o_config_fault");
  assert property (@(posedge clk) disable iff (!rst_n)
      (fail_silent && fail_silent_prev) |-> (can_tx == RECESSIVE))
  else $error("o_can_tx dominant while fail-silent");

endmodule
