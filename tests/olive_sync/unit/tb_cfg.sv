// Unit test of olive_sync_cfg: commit condition and its exact timing, derived values, the refusal
// rules at every boundary (timing, mode, triple sampling, shadow parity), pending and shadow-valid,
// upsets injected into the active flops (parity and plausibility) with fail-silent, the default
// set in use while it holds, and its recovery, reset in operation, for three parameter sets,
// against a reference model written from the specification.
`timescale 1ns / 1ps
module tb_cfg;
  import olive_sync_pkg::*;
  import olive_sync_tb_cfg_model::*;

  localparam realtime HALF_PERIOD_NS = 12.5;
  localparam realtime SETTLE_NS = 1.0;
  localparam realtime CHECK_AFTER_NS = 0.5;  // the stimulus resumes after the edge's checks
  localparam int WATCHDOG_CLOCKS = 2000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int READY_CLOCKS = 11;  // shadow write in clock w: commit possible from clock w + 11
  localparam int READY_MAX_CLOCKS = 16;  // waits of the stimulus, longer than the ready time
  localparam int STEADY_CLOCKS = READY_MAX_CLOCKS + 1;
  localparam int NUM_SETS = NUM_PARAM_SETS;
  localparam int START_RESET_CLOCKS = 3;
  localparam int RANDOM_CLOCKS = 120000;
  localparam int RANDOM_LEGAL_SETS = 400;
  localparam int PER_MILLE = 1000;
  localparam int NUM_FIELDS = 5;
  localparam int NUM_CONDITIONS = 5;
  localparam int WITHHOLD_CLOCKS = 40;
  localparam int UPSET_PASSES = 2;
  localparam int FAIL_SILENT_WAIT_MAX = 4;
  localparam int INJECT_MASK_W = 128;  // wider than every protected flop
  localparam int PLAUSIBILITY_TRIALS = 400;

  // Field order used by the boundary sweep
  localparam int FIELD_PRESCALER = 0;
  localparam int FIELD_PROP_SEG = 1;
  localparam int FIELD_PHASE_SEG1 = 2;
  localparam int FIELD_PHASE_SEG2 = 3;
  localparam int FIELD_SJW = 4;
  localparam int FIELD_MIN[NUM_FIELDS] = '{
      PRESCALER_MIN,
      PROP_SEG_MIN,
      PHASE_SEG1_MIN,
      PHASE_SEG2_MIN,
      SJW_MIN
  };
  localparam int FIELD_MAX[NUM_FIELDS] = '{
      PRESCALER_MAX,
      PROP_SEG_MAX,
      PHASE_SEG1_MAX,
      PHASE_SEG2_MAX,
      SJW_MAX
  };

  // Commit conditions outside cfg, in the order they are withheld
  localparam int COND_BIT_END = 0;
  localparam int COND_BUS_IDLE = 1;
  localparam int COND_SPI_IDLE = 2;
  localparam int COND_FILTER_IDLE = 3;
  localparam int COND_RX_RECESSIVE = 4;

  // Protected flops of cfg that the upset injection flips, by the names of the specification
  localparam int TARGET_ACTIVE = 0;
  localparam int TARGET_ACTIVE_MODE = 1;
  localparam int TARGET_FIELD_PARITY = 2;
  localparam int TARGET_DERIVED = 3;
  localparam int TARGET_DERIVED_PARITY = 4;
  localparam int NUM_TARGETS = 5;
  localparam int TARGET_BITS[NUM_TARGETS] = '{
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W,
      $bits(timing_derived_t),
      DERIVED_PARITY_W
  };
  localparam string TARGET_NAME[NUM_TARGETS] = '{
      "active_r",
      "active_mode_r",
      "field_parity_r",
      "derived_r",
      "derived_parity_r"
  };

  logic clk;
  logic rst_n;
  timing_t shadow[NUM_SETS];
  mode_cfg_t shadow_mode[NUM_SETS];
  logic [FIELD_PARITY_W-1:0] shadow_parity[NUM_SETS];
  logic shadow_written;
  logic bit_end;
  logic bus_idle;
  logic spi_busy;
  logic rx_pending;
  logic rx_level;
  timing_t active[NUM_SETS];
  mode_cfg_t active_mode[NUM_SETS];
  op_mode_e mode[NUM_SETS];
  logic sam[NUM_SETS];
  timing_derived_t derived[NUM_SETS];
  logic pending[NUM_SETS];
  logic shadow_valid[NUM_SETS];
  logic commit[NUM_SETS];
  logic refused[NUM_SETS];
  logic fail_silent[NUM_SETS];
  logic config_fault_set[NUM_SETS];
  logic config_fault[NUM_SETS];
  timing_derived_t run_derived[NUM_SETS];
  op_mode_e run_mode[NUM_SETS];
  logic run_sam[NUM_SETS];

  // Upset request, the same flop bits in every instance: forced while high, released after
  logic inject_force = 1'b0;
  int inject_target = 0;
  logic [INJECT_MASK_W-1:0] inject_mask = '0;

  for (genvar inst = 0; inst < NUM_SETS; inst++) begin : g_dut
    olive_sync_cfg #(
        .PRESCALER (SET_PRESCALER[inst]),
        .PROP_SEG  (SET_PROP_SEG[inst]),
        .PHASE_SEG1(SET_PHASE_SEG1[inst]),
        .PHASE_SEG2(SET_PHASE_SEG2[inst]),
        .SJW       (SET_SJW[inst])
    ) u_dut (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_shadow          (shadow[inst]),
        .i_shadow_mode     (shadow_mode[inst]),
        .i_shadow_parity   (shadow_parity[inst]),
        .i_shadow_written  (shadow_written),
        .i_bit_end         (bit_end),
        .i_bus_idle        (bus_idle),
        .i_spi_busy        (spi_busy),
        .i_rx_pending      (rx_pending),
        .i_rx_level        (rx_level),
        .o_active          (active[inst]),
        .o_active_mode     (active_mode[inst]),
        .o_mode            (mode[inst]),
        .o_sam             (sam[inst]),
        .o_derived         (derived[inst]),
        .o_pending         (pending[inst]),
        .o_shadow_valid    (shadow_valid[inst]),
        .o_commit          (commit[inst]),
        .o_refused         (refused[inst]),
        .o_fail_silent     (fail_silent[inst]),
        .o_config_fault_set(config_fault_set[inst]),
        .o_config_fault    (config_fault[inst]),
        .o_run_derived     (run_derived[inst]),
        .o_run_mode        (run_mode[inst]),
        .o_run_sam         (run_sam[inst])
    );

    // An upset: the flop is forced to its value with the mask bits inverted for one clock, then
    // released; it keeps that value after the release, as a flop hit by a single-event upset does
    timing_t upset_active;
    mode_cfg_t upset_mode;
    logic [FIELD_PARITY_W-1:0] upset_field_parity;
    timing_derived_t upset_derived;
    logic [DERIVED_PARITY_W-1:0] upset_derived_parity;
    always @(inject_force) begin
      if (inject_force) begin
        case (inject_target)
          TARGET_ACTIVE: `OLIVE_SYNC_TB_UPSET(u_dut.active_r, upset_active, inject_mask)
          TARGET_ACTIVE_MODE: `OLIVE_SYNC_TB_UPSET(u_dut.active_mode_r, upset_mode, inject_mask)
          TARGET_FIELD_PARITY:
          `OLIVE_SYNC_TB_UPSET(u_dut.field_parity_r, upset_field_parity, inject_mask)
          TARGET_DERIVED: `OLIVE_SYNC_TB_UPSET(u_dut.derived_r, upset_derived, inject_mask)
          default: `OLIVE_SYNC_TB_UPSET(u_dut.derived_parity_r, upset_derived_parity, inject_mask)
        endcase
      end else begin
        case (inject_target)
          TARGET_ACTIVE: release u_dut.active_r;
          TARGET_ACTIVE_MODE: release u_dut.active_mode_r;
          TARGET_FIELD_PARITY: release u_dut.field_parity_r;
          TARGET_DERIVED: release u_dut.derived_r;
          default: release u_dut.derived_parity_r;
        endcase
      end
    end

  end

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------
  function automatic bit shadow_accepted(input int inst);
    return model_accepts(shadow[inst], shadow_mode[inst], shadow_parity[inst]);
  endfunction

  timing_t model_active[NUM_SETS];
  mode_cfg_t model_active_mode[NUM_SETS];
  logic [FIELD_PARITY_W-1:0] model_field_parity[NUM_SETS];
  timing_derived_t model_derived[NUM_SETS];
  logic [DERIVED_PARITY_W-1:0] model_derived_parity_r[NUM_SETS];
  bit model_pending[NUM_SETS];
  bit model_fail_silent[NUM_SETS];
  bit model_fault_set[NUM_SETS];
  longint last_write_clock;  // clock of the latest shadow write since reset, -1 for none
  longint shadow_change_clock;
  longint clock_count;
  bit checking;  // the DUT has been reset since time 0
  bit in_reset;
  bit injecting;  // an upset test is running: a configuration fault may be expected
  int errors;
  int cases;
  int commits_seen;
  int refusals_seen;
  int commit_latency_min;  // clocks from the write to the commit clock, over every commit
  int commit_latency_at_ready;  // commits in exactly clock w + READY_CLOCKS
  int shadow_valid_latency_max;  // clocks from a shadow change to o_shadow_valid following it
  int upsets_injected;
  int fail_silent_latency_max;
  int fail_silent_latency_min;
  int false_fault_clocks;  // clocks with a fault output high outside the upset tests
  int default_set_clocks;  // clocks checked with the default set in use
  int plausibility_faults;  // parity-keeping upsets that the plausibility check must catch
  int plausibility_passes;  // parity-keeping upsets that keep every relation
  int fault_free_clocks;
  bit valid_waiting[NUM_SETS];

  // Inputs of the clock that has just ended, captured at its closing edge
  bit edge_rst_n;
  bit edge_written;
  bit edge_conditions;
  bit edge_mismatch[NUM_SETS];

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS)
      $display("ERROR t=%0t clock=%0d %s", $realtime, clock_count, what);
  endtask

  function automatic bit external_conditions();
    return bit_end && bus_idle && !spi_busy && !rx_pending && (rx_level == RECESSIVE);
  endfunction

  // A configuration fault now: the active fields or derived values no longer match their stored
  // parity, or the active set fails the plausibility check
  function automatic bit model_mismatch(input int inst);
    return model_fault_now(
        model_active[inst],
        model_active_mode[inst],
        model_field_parity[inst],
        model_derived[inst],
        model_derived_parity_r[inst]
    );
  endfunction

  task automatic model_reset_set(input int inst);
    model_active[inst] = param_set(inst);
    model_active_mode[inst] = MODE_CFG_RESET;
    model_field_parity[inst] = model_fields_parity(param_set(inst), MODE_CFG_RESET);
    model_derived[inst] = model_derive(param_set(inst));
    model_derived_parity_r[inst] = model_derived_parity(model_derived[inst]);
    model_pending[inst] = 1'b0;
    model_fail_silent[inst] = 1'b0;
    model_fault_set[inst] = 1'b0;
  endtask

  // One clock of the stimulus: its inputs are set, the closing edge comes, and the model and the
  // comparison of that edge have run when it returns
  task automatic cycle();
    @(posedge clk);
    #(SETTLE_NS + CHECK_AFTER_NS);
  endtask

  // The model and the checks run in one process at every edge, so that their code exists once:
  // the inputs of the clock that has just ended are captured at the edge, the outputs are compared
  // after it
  always @(posedge clk) begin
    edge_rst_n = rst_n;
    edge_written = shadow_written;
    edge_conditions = external_conditions();
    for (int inst = 0; inst < NUM_SETS; inst++) edge_mismatch[inst] = model_mismatch(inst);
    #(SETTLE_NS);
    clock_step();
  end

  // The model's next state from the captured inputs, then the comparison of every flop
  task automatic clock_step();
    bit commit_may;
    bit commit_must;
    bit strobe;
    bit accepted;
    longint since_write;
    clock_count++;
    if (!edge_rst_n) begin
      checking = 1'b1;
      in_reset = 1'b1;
      last_write_clock = -1;
      for (int inst = 0; inst < NUM_SETS; inst++) model_reset_set(inst);
    end else if (checking) begin
      in_reset = 1'b0;
      since_write = clock_count - 1 - last_write_clock;
      for (int inst = 0; inst < NUM_SETS; inst++) begin
        accepted = 1'b0;
        commit_may = model_pending[inst] && edge_conditions && !edge_written
                   && (last_write_clock >= 0) && (since_write >= READY_CLOCKS);
        commit_must = commit_may;
        strobe = commit[inst] || refused[inst];
        if (commit[inst] && refused[inst]) begin
          report_error($sformatf("set %0d: o_commit and o_refused together", inst));
        end
        if (strobe && !commit_may) begin
          report_error($sformatf(
                       "set %0d: commit strobe after a clock without the commit condition %s",
                       inst,
                       $sformatf(
                           "(pending=%0b conditions=%0b written=%0b clocks since write=%0d)",
                           model_pending[inst],
                           edge_conditions,
                           edge_written,
                           since_write
                       )
                       ));
        end else if (!strobe && commit_must) begin
          report_error($sformatf(
                       "set %0d: no commit %0d clocks after the write %s",
                       inst,
                       since_write,
                       "with the whole commit condition met"
                       ));
        end
        if (strobe && commit_may) begin
          cases++;
          if (since_write < commit_latency_min) commit_latency_min = int'(since_write);
          if (since_write == READY_CLOCKS) commit_latency_at_ready++;
          if (shadow_accepted(inst)) begin
            commits_seen++;
            if (!commit[inst]) begin
              report_error($sformatf(
                           "set %0d: accepted set %s %s parity %b refused",
                           inst,
                           timing_text(
                               shadow[inst]
                           ),
                           mode_text(
                               shadow_mode[inst]
                           ),
                           shadow_parity[inst]
                           ));
            end
            model_active[inst] = shadow[inst];
            model_active_mode[inst] = shadow_mode[inst];
            model_field_parity[inst] = shadow_parity[inst];
            model_derived[inst] = model_derive(shadow[inst]);
            model_derived_parity_r[inst] = model_derived_parity(model_derived[inst]);
            accepted = 1'b1;
          end else begin
            refusals_seen++;
            if (!refused[inst]) begin
              report_error($sformatf(
                           "set %0d: refused set %s %s parity %b accepted",
                           inst,
                           timing_text(
                               shadow[inst]
                           ),
                           mode_text(
                               shadow_mode[inst]
                           ),
                           shadow_parity[inst]
                           ));
            end
          end
          model_pending[inst] = 1'b0;
        end
        if (edge_written) model_pending[inst] = 1'b1;
        // Fail-silent rises one clock after a parity mismatch and clears with an accepted commit
        if (accepted) begin
          model_fault_set[inst]   = 1'b0;
          model_fail_silent[inst] = 1'b0;
        end else begin
          model_fault_set[inst] = edge_mismatch[inst] && !model_fail_silent[inst];
          if (edge_mismatch[inst]) model_fail_silent[inst] = 1'b1;
        end
      end
      if (edge_written) last_write_clock = clock_count - 1;
    end
    if (checking) compare_outputs();
  endtask

  // The set in use by the timing units: the default set (the parameters, NORMAL, SAM 0) while
  // FAIL_SILENT is set, the active flops otherwise
  task automatic check_run_set(input int inst);
    timing_derived_t expected_derived;
    op_mode_e expected_mode;
    logic expected_sam;
    if (model_fail_silent[inst]) begin
      expected_derived = model_derive(param_set(inst));
      expected_mode = MODE_NORMAL;
      expected_sam = 1'b0;
      default_set_clocks++;
    end else begin
      expected_derived = model_derived[inst];
      expected_mode = op_mode_e'(model_active_mode[inst].mode[1:0]);
      expected_sam = model_active_mode[inst].sam[0];
    end
    if (run_derived[inst] !== expected_derived) begin
      report_error($sformatf(
                   "set %0d: o_run_derived %s expected %s (fail-silent %0b)",
                   inst,
                   derived_text(
                       run_derived[inst]
                   ),
                   derived_text(
                       expected_derived
                   ),
                   model_fail_silent[inst]
                   ));
    end
    if ((run_mode[inst] !== expected_mode) || (run_sam[inst] !== expected_sam)) begin
      report_error($sformatf(
                   "set %0d: o_run_mode %0d o_run_sam %b expected %0d and %b (fail-silent %0b)",
                   inst,
                   run_mode[inst],
                   run_sam[inst],
                   expected_mode,
                   expected_sam,
                   model_fail_silent[inst]
                   ));
    end
  endtask

  task automatic check_fault_outputs(input int inst);
    bit expected_fault;
    expected_fault = model_mismatch(inst) || model_fail_silent[inst];
    if (fail_silent[inst] !== model_fail_silent[inst]) begin
      report_error(
          $sformatf(
          "set %0d: o_fail_silent %b expected %b", inst, fail_silent[inst], model_fail_silent[inst]
          ));
    end
    if (config_fault_set[inst] !== model_fault_set[inst]) begin
      report_error($sformatf(
                   "set %0d: o_config_fault_set %b expected %b",
                   inst,
                   config_fault_set[inst],
                   model_fault_set[inst]
                   ));
    end
    if (config_fault[inst] !== expected_fault) begin
      report_error($sformatf(
                   "set %0d: o_config_fault %b expected %b (mismatch %0b, fail-silent %0b)",
                   inst,
                   config_fault[inst],
                   expected_fault,
                   model_mismatch(
                       inst
                   ),
                   model_fail_silent[inst]
                   ));
    end
    check_run_set(inst);
    if (!injecting) begin
      fault_free_clocks++;
      if ((config_fault[inst] !== 1'b0) || (fail_silent[inst] !== 1'b0)
          || (config_fault_set[inst] !== 1'b0)) begin
        false_fault_clocks++;
      end
    end
  endtask

  task automatic compare_outputs();
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      cases++;
      if (active[inst] !== model_active[inst]) begin
        report_error($sformatf(
                     "set %0d: o_active %s expected %s",
                     inst,
                     timing_text(
                         active[inst]
                     ),
                     timing_text(
                         model_active[inst]
                     )
                     ));
      end
      if (active_mode[inst] !== model_active_mode[inst]) begin
        report_error($sformatf(
                     "set %0d: o_active_mode %s expected %s",
                     inst,
                     mode_text(
                         active_mode[inst]
                     ),
                     mode_text(
                         model_active_mode[inst]
                     )
                     ));
      end
      if ((mode[inst] !== op_mode_e'(model_active_mode[inst].mode[1:0]))
          || (sam[inst] !== model_active_mode[inst].sam[0])) begin
        report_error($sformatf(
                     "set %0d: o_mode %0d o_sam %b expected %0d and %b",
                     inst,
                     mode[inst],
                     sam[inst],
                     model_active_mode[inst].mode[1:0],
                     model_active_mode[inst].sam[0]
                     ));
      end
      if (derived[inst] !== model_derived[inst]) begin
        report_error($sformatf(
                     "set %0d: o_derived %s expected %s (active %s)",
                     inst,
                     derived_text(
                         derived[inst]
                     ),
                     derived_text(
                         model_derived[inst]
                     ),
                     timing_text(
                         model_active[inst]
                     )
                     ));
      end
      if (pending[inst] !== model_pending[inst]) begin
        report_error($sformatf(
                     "set %0d: o_pending %b expected %b", inst, pending[inst], model_pending[inst]
                     ));
      end
      if (in_reset && (commit[inst] || refused[inst])) begin
        report_error($sformatf("set %0d: commit strobe in reset", inst));
      end
      check_fault_outputs(inst);
      if ($isunknown(
              {
                active[inst],
                active_mode[inst],
                mode[inst],
                sam[inst],
                derived[inst],
                pending[inst],
                shadow_valid[inst],
                commit[inst],
                refused[inst],
                fail_silent[inst],
                config_fault_set[inst],
                config_fault[inst]
              }
          )) begin
        report_error($sformatf("set %0d: unknown output bits", inst));
      end
      // Validity of a shadow set that has been stable long enough for any pipelining
      if (clock_count - shadow_change_clock >= STEADY_CLOCKS) begin
        if (shadow_valid[inst] !== shadow_accepted(inst)) begin
          report_error($sformatf(
                       "set %0d: o_shadow_valid %b for shadow %s %s parity %b",
                       inst,
                       shadow_valid[inst],
                       timing_text(
                           shadow[inst]
                       ),
                       mode_text(
                           shadow_mode[inst]
                       ),
                       shadow_parity[inst]
                       ));
        end
      end
      if (valid_waiting[inst] && (shadow_valid[inst] === shadow_accepted(inst))) begin
        valid_waiting[inst] = 1'b0;
        if (clock_count - shadow_change_clock > shadow_valid_latency_max) begin
          shadow_valid_latency_max = int'(clock_count - shadow_change_clock);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------------
  task automatic set_conditions(input bit all_true, input int withheld);
    bit value[NUM_CONDITIONS];
    for (int index = 0; index < NUM_CONDITIONS; index++) value[index] = all_true;
    if ((withheld >= 0) && (withheld < NUM_CONDITIONS)) value[withheld] = 1'b0;
    bit_end = value[COND_BIT_END];
    bus_idle = value[COND_BUS_IDLE];
    spi_busy = !value[COND_SPI_IDLE];
    rx_pending = !value[COND_FILTER_IDLE];
    rx_level = value[COND_RX_RECESSIVE] ? RECESSIVE : DOMINANT;
  endtask

  // A shadow write as the register port makes it: SPI busy in the write clock; the new set, its
  // mode fields and its stored parity (the fields' parity with parity_flips inverted) are on the
  // inputs either from the strobe on or from the clock after it (the strobe may come in the clock
  // at whose end the register loads), and held
  task automatic write_shadow_cfg(input timing_t timing, input mode_cfg_t mode_cfg,
                                  input logic [FIELD_PARITY_W-1:0] parity_flips,
                                  input bit busy_in_write_clock);
    bit value_after_strobe;
    logic [FIELD_PARITY_W-1:0] parity;
    value_after_strobe = ($urandom_range(0, 1) == 1);
    parity = model_fields_parity(timing, mode_cfg) ^ parity_flips;
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      valid_waiting[inst] = (model_accepts(timing, mode_cfg, parity) != shadow_accepted(inst));
      if (!value_after_strobe) begin
        shadow[inst] = timing;
        shadow_mode[inst] = mode_cfg;
        shadow_parity[inst] = parity;
      end
    end
    shadow_written = 1'b1;
    if (busy_in_write_clock) spi_busy = 1'b1;
    shadow_change_clock = clock_count + longint'(value_after_strobe);
    cycle();
    shadow_written = 1'b0;
    if (value_after_strobe) begin
      for (int inst = 0; inst < NUM_SETS; inst++) begin
        shadow[inst] = timing;
        shadow_mode[inst] = mode_cfg;
        shadow_parity[inst] = parity;
      end
    end
  endtask

  // The timing fields alone, with the mode fields at their reset values and a matching parity
  task automatic write_shadow(input timing_t timing, input bit busy_in_write_clock);
    write_shadow_cfg(timing, MODE_CFG_RESET, '0, busy_in_write_clock);
  endtask

  task automatic run_clocks(input int count);
    for (int index = 0; index < count; index++) cycle();
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      valid_waiting[inst] = 1'b0;
      shadow[inst] = param_set(inst);
      shadow_mode[inst] = MODE_CFG_RESET;
      shadow_parity[inst] = model_fields_parity(param_set(inst), MODE_CFG_RESET);
    end
    shadow_change_clock = clock_count;
    run_clocks(clocks);
    rst_n = 1'b1;
  endtask

  function automatic timing_t set_field(input timing_t base, input int field, input int value);
    timing_t timing;
    timing = base;
    case (field)
      FIELD_PRESCALER: timing.prescaler = FIELD_W'(value);
      FIELD_PROP_SEG: timing.prop_seg = FIELD_W'(value);
      FIELD_PHASE_SEG1: timing.phase_seg1 = FIELD_W'(value);
      FIELD_PHASE_SEG2: timing.phase_seg2 = FIELD_W'(value);
      default: timing.sjw = FIELD_W'(value);
    endcase
    return timing;
  endfunction

  // Write a set, let the derived values settle, then open the commit condition for one clock
  task automatic write_and_commit_cfg(input timing_t timing, input mode_cfg_t mode_cfg,
                                      input logic [FIELD_PARITY_W-1:0] parity_flips);
    set_conditions(1'b0, -1);
    write_shadow_cfg(timing, mode_cfg, parity_flips, 1'b1);
    spi_busy = 1'b0;
    run_clocks(READY_MAX_CLOCKS + int'($urandom_range(0, 3)));
    set_conditions(1'b1, -1);
    cycle();
    set_conditions(1'b0, -1);
    run_clocks(2);
  endtask

  task automatic write_and_commit(input timing_t timing);
    write_and_commit_cfg(timing, MODE_CFG_RESET, '0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------------
  task automatic test_reset_values();
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      cases++;
      if (shadow_valid[inst] !== 1'b1) begin
        report_error($sformatf("set %0d: o_shadow_valid %b after reset", inst, shadow_valid[inst]));
      end
    end
    set_conditions(1'b1, -1);
    run_clocks(WITHHOLD_CLOCKS);  // nothing pending: no commit
    set_conditions(1'b0, -1);
  endtask

  // Each outside condition withheld in turn while the others hold; the commit comes exactly in
  // the first clock that meets them all
  task automatic test_withhold_each();
    timing_t timing;
    for (int withheld = 0; withheld < NUM_CONDITIONS; withheld++) begin
      timing = random_legal_set();
      set_conditions(1'b0, -1);
      write_shadow(timing, 1'b1);
      set_conditions(1'b1, withheld);
      run_clocks(WITHHOLD_CLOCKS + int'($urandom_range(0, 7)));
      set_conditions(1'b1, -1);
      cycle();  // the model demands the commit in this clock
      set_conditions(1'b1, withheld);
      run_clocks(3);
    end
    // Two conditions missing, then one of them released: still no commit
    for (int trial = 0; trial < NUM_CONDITIONS; trial++) begin
      timing = random_legal_set();
      set_conditions(1'b0, -1);
      write_shadow(timing, 1'b1);
      set_conditions(1'b1, trial);
      if (trial != COND_BUS_IDLE) bus_idle = 1'b0;
      else bit_end = 1'b0;
      run_clocks(WITHHOLD_CLOCKS);
      set_conditions(1'b1, trial);
      run_clocks(2);
      set_conditions(1'b1, -1);
      cycle();
      set_conditions(1'b0, -1);
      run_clocks(2);
    end
    // Nothing pending after a commit: the condition held for long makes no second commit
    set_conditions(1'b1, -1);
    run_clocks(WITHHOLD_CLOCKS);
    set_conditions(1'b0, -1);
  endtask

  // The condition is met from the clock after the write on: the commit waits for the derived
  // values and carries the new values
  task automatic test_early_condition();
    timing_t timing;
    for (int trial = 0; trial < 20; trial++) begin
      timing = (trial % 2 == 0) ? random_legal_set() : random_any_set();
      set_conditions(1'b0, -1);
      write_shadow(timing, 1'b1);
      set_conditions(1'b1, -1);
      run_clocks(READY_MAX_CLOCKS + 2);
      set_conditions(1'b0, -1);
      run_clocks(2);
    end
    // One-clock windows at every distance from the write: a commit comes only from the ready
    // clock on and carries the values of the set written
    for (int distance = 1; distance <= READY_MAX_CLOCKS + 1; distance++) begin
      timing = random_legal_set();
      set_conditions(1'b0, -1);
      write_shadow(timing, 1'b1);
      run_clocks(distance - 1);
      set_conditions(1'b1, -1);
      cycle();
      set_conditions(1'b0, -1);
      run_clocks(READY_MAX_CLOCKS + 2);
      set_conditions(1'b1, -1);
      cycle();
      set_conditions(1'b0, -1);
      run_clocks(2);
    end
    // A write strobe in a clock that meets the outside conditions does not commit in that clock
    for (int trial = 0; trial < 4; trial++) begin
      set_conditions(1'b1, -1);
      write_shadow(random_legal_set(), 1'b0);
      run_clocks(READY_MAX_CLOCKS + 2);
      set_conditions(1'b0, -1);
      write_shadow(random_any_set(), 1'b1);
      spi_busy = 1'b0;
      run_clocks(READY_MAX_CLOCKS);
      set_conditions(1'b1, -1);
      write_shadow(random_legal_set(), 1'b0);  // pending and ready from before, new write now
      run_clocks(READY_MAX_CLOCKS + 2);
      set_conditions(1'b0, -1);
    end
  endtask

  // Readiness exactly: with the write in clock w the condition in clock w + 10 alone makes no
  // commit, in clock w + 11 it does; a second write restarts the count
  task automatic test_ready_exact();
    int restart_after;
    for (int trial = 0; trial < 36; trial++) begin
      set_conditions(1'b0, -1);
      write_shadow_cfg((trial % 4 == 3) ? random_any_set() : random_legal_set(),
                       random_legal_mode(), '0, 1'b1);
      spi_busy = 1'b0;
      if (trial % 3 != 0) begin
        // Second write 1 .. 12 clocks after the first: the count starts again from it
        restart_after = int'($urandom_range(1, READY_CLOCKS + 1));
        run_clocks(restart_after - 1);
        if (trial % 2 == 0) set_conditions(1'b1, -1);  // the condition is met all along
        write_shadow_cfg(random_legal_set(), random_legal_mode(), '0, 1'b0);
        spi_busy = 1'b0;
        set_conditions(1'b0, -1);
      end
      case (trial % 3)
        0: begin
          // The condition from the clock after the write: the commit comes in clock w + 11
          set_conditions(1'b1, -1);
          run_clocks(READY_CLOCKS + 2);
        end
        1: begin
          // The condition in clock w + 10 alone, then from clock w + 11
          run_clocks(READY_CLOCKS - 2);
          set_conditions(1'b1, -1);
          cycle();
          set_conditions(1'b0, -1);
          run_clocks(1);
          set_conditions(1'b1, -1);
          cycle();
        end
        default: begin
          // The condition in clock w + 10 alone, then in clock w + 11 alone
          run_clocks(READY_CLOCKS - 2);
          set_conditions(1'b1, -1);
          cycle();
          cycle();
        end
      endcase
      set_conditions(1'b0, -1);
      run_clocks(2);
    end
  endtask

  // Bus busy: the write waits for idle; SPI busy: the write waits for the frame to end
  task automatic test_busy_waits();
    for (int trial = 0; trial < 6; trial++) begin
      set_conditions(1'b1, -1);
      bus_idle = 1'b0;
      write_shadow(random_legal_set(), 1'b1);
      spi_busy = 1'b0;
      run_clocks(int'($urandom_range(20, 300)));
      bus_idle = 1'b1;
      run_clocks(3);
      set_conditions(1'b1, -1);
      spi_busy = 1'b1;
      write_shadow(random_legal_set(), 1'b1);
      run_clocks(int'($urandom_range(20, 300)));
      spi_busy = 1'b0;
      run_clocks(3);
      set_conditions(1'b0, -1);
    end
  endtask

  // Every field at min - 1, min, max, max + 1 where an 8-bit value holds it, and at 0 and 255;
  // SJW against PHASE_SEG2 at the boundary
  task automatic test_refusal_boundaries();
    timing_t base;
    timing_t timing;
    int values[6];
    base = timing_from_ints(7, 10, 6, 6, 4);
    for (int field = 0; field < NUM_FIELDS; field++) begin
      values = '{
          FIELD_MIN[field] - 1,
          FIELD_MIN[field],
          FIELD_MAX[field],
          FIELD_MAX[field] + 1,
          0,
          FIELD_MAX_VALUE
      };
      foreach (values[index]) begin
        if ((values[index] < 0) || (values[index] > FIELD_MAX_VALUE)) continue;
        timing = set_field(base, field, values[index]);
        // Keep SJW <= PHASE_SEG2 out of the way when sweeping SJW and PHASE_SEG2 on their own
        if (field == FIELD_SJW) timing.phase_seg2 = FIELD_W'(PHASE_SEG2_MAX);
        if (field == FIELD_PHASE_SEG2) timing.sjw = FIELD_W'(SJW_MIN);
        write_and_commit(timing);
        write_and_commit(random_legal_set());  // back to a known legal active set
      end
    end
    for (int phase_seg2 = PHASE_SEG2_MIN; phase_seg2 <= PHASE_SEG2_MAX; phase_seg2++) begin
      timing = random_legal_set();
      timing.phase_seg2 = FIELD_W'(phase_seg2);
      timing.sjw = FIELD_W'(phase_seg2);
      write_and_commit(timing);  // SJW = PHASE_SEG2: accepted
      timing.sjw = FIELD_W'(phase_seg2 + 1);
      write_and_commit(timing);  // SJW = PHASE_SEG2 + 1: refused
      if (phase_seg2 > PHASE_SEG2_MIN) begin
        timing.sjw = FIELD_W'(phase_seg2 - 1);
        write_and_commit(timing);
      end
    end
    // The extreme legal sets
    write_and_commit(timing_from_ints(
                     PRESCALER_MAX, PROP_SEG_MAX, PHASE_SEG1_MAX, PHASE_SEG2_MAX, SJW_MAX));
    write_and_commit(timing_from_ints(
                     PRESCALER_MIN, PROP_SEG_MIN, PHASE_SEG1_MIN, PHASE_SEG2_MIN, SJW_MIN));
    write_and_commit(
        timing_from_ints(
        FIELD_MAX_VALUE, FIELD_MAX_VALUE, FIELD_MAX_VALUE, FIELD_MAX_VALUE, FIELD_MAX_VALUE));
    write_and_commit(timing_from_ints(0, 0, 0, 0, 0));
  endtask

  // Mode and triple sampling: every legal pair committed with the timing; codes 4..255 and SAM
  // values 2..255 refused like an illegal timing set, the active set and mode unchanged
  task automatic test_mode_and_sam();
    mode_cfg_t mode_cfg;
    int illegal_modes[8];
    int illegal_sams[7];
    illegal_modes = '{4, 5, 7, 8, 127, 128, 254, 255};
    illegal_sams  = '{2, 3, 4, 127, 128, 254, 255};
    for (int code = 0; code <= 3; code++) begin
      for (int sam_value = 0; sam_value <= 1; sam_value++) begin
        mode_cfg.mode = FIELD_W'(code);
        mode_cfg.sam  = FIELD_W'(sam_value);
        write_and_commit_cfg(random_legal_set(), mode_cfg, '0);
      end
    end
    foreach (illegal_modes[index]) begin
      write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
      mode_cfg.mode = FIELD_W'(illegal_modes[index]);
      mode_cfg.sam  = FIELD_W'($urandom_range(0, 1));
      write_and_commit_cfg(random_legal_set(), mode_cfg, '0);
    end
    foreach (illegal_sams[index]) begin
      write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
      mode_cfg.mode = FIELD_W'($urandom_range(0, 3));
      mode_cfg.sam  = FIELD_W'(illegal_sams[index]);
      write_and_commit_cfg(random_legal_set(), mode_cfg, '0);
    end
    for (int trial = 0; trial < 60; trial++) begin
      write_and_commit_cfg((trial % 5 == 0) ? random_any_set() : random_legal_set(),
                           random_any_mode(), '0);
    end
  endtask

  // A stored shadow parity that does not match the fields refuses the set, for each of the seven
  // parity bits alone and for several together
  task automatic test_parity_refusal();
    for (int pass = 0; pass < 2; pass++) begin
      for (int parity_bit = 0; parity_bit < FIELD_PARITY_W; parity_bit++) begin
        write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
        write_and_commit_cfg(random_legal_set(), random_legal_mode(),
                             FIELD_PARITY_W'(1 << parity_bit));
      end
    end
    for (int trial = 0; trial < 20; trial++) begin
      write_and_commit_cfg(random_legal_set(), random_legal_mode(), FIELD_PARITY_W'($urandom_range(
                           1, (1 << FIELD_PARITY_W) - 1)));
      write_and_commit_cfg(random_any_set(), random_any_mode(), FIELD_PARITY_W'($urandom_range(0, 1
                           ) ? 0 : $urandom));
    end
    write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
  endtask

  // Two writes before one commit: the last one wins, legal or not
  task automatic test_two_writes();
    timing_t first;
    timing_t second;
    for (int trial = 0; trial < 24; trial++) begin
      first  = (trial % 3 == 1) ? random_any_set() : random_legal_set();
      second = (trial % 2 == 0) ? random_legal_set() : random_any_set();
      set_conditions(1'b0, -1);
      write_shadow(first, 1'b1);
      spi_busy = 1'b0;
      run_clocks(int'($urandom_range(0, READY_MAX_CLOCKS + 4)));
      write_shadow(second, 1'b1);
      spi_busy = 1'b0;
      if (trial % 4 == 0) set_conditions(1'b1, -1);  // condition met while still computing
      run_clocks(READY_MAX_CLOCKS + 2);
      set_conditions(1'b1, -1);
      cycle();
      set_conditions(1'b0, -1);
      run_clocks(2);
    end
  endtask

  // Random legal sets: the derived values are checked against the model's products
  task automatic test_random_legal();
    for (int trial = 0; trial < RANDOM_LEGAL_SETS; trial++) begin
      if (trial % 2 == 0) write_and_commit(random_legal_set());
      else write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
    end
  endtask

  // Reset in the middle of a computation, with a pending set, and after a commit
  task automatic test_reset_in_operation();
    for (int trial = 0; trial < 12; trial++) begin
      set_conditions(1'b0, -1);
      write_shadow_cfg(random_legal_set(), random_legal_mode(), '0, 1'b1);
      spi_busy = 1'b0;
      run_clocks(int'($urandom_range(0, READY_MAX_CLOCKS + 4)));
      if (trial % 3 == 0) set_conditions(1'b1, -1);
      apply_reset(int'($urandom_range(1, 3)));
      run_clocks(WITHHOLD_CLOCKS);  // nothing pending after reset, even with the condition met
      set_conditions(1'b0, -1);
      write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
      apply_reset(1);
      run_clocks(2);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Upset injection
  // ---------------------------------------------------------------------------------------------
  task automatic model_flip(input int target, input logic [INJECT_MASK_W-1:0] mask);
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      case (target)
        TARGET_ACTIVE: model_active[inst] ^= mask[$bits(timing_t)-1:0];
        TARGET_ACTIVE_MODE: model_active_mode[inst] ^= mask[$bits(mode_cfg_t)-1:0];
        TARGET_FIELD_PARITY: model_field_parity[inst] ^= mask[FIELD_PARITY_W-1:0];
        TARGET_DERIVED: model_derived[inst] ^= mask[$bits(timing_derived_t)-1:0];
        default: model_derived_parity_r[inst] ^= mask[DERIVED_PARITY_W-1:0];
      endcase
    end
  endtask

  // The bits of mask inverted in one flop between two clock edges (clock f), in every instance:
  // the fault output follows the model at once; when the model sees a fault now, fail-silent and
  // the fault event follow in clock f + 1
  task automatic inject_upset_mask(input int target, input logic [INJECT_MASK_W-1:0] mask);
    bit all_silent;
    bit fault_before[NUM_SETS];
    bit fault_expected;
    for (int inst = 0; inst < NUM_SETS; inst++) fault_before[inst] = model_fail_silent[inst];
    inject_target = target;
    inject_mask   = mask;
    inject_force  = 1'b1;
    model_flip(target, mask);
    upsets_injected++;
    fault_expected = 1'b1;
    for (int inst = 0; inst < NUM_SETS; inst++) fault_expected &= model_mismatch(inst);
    #(SETTLE_NS);
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      cases++;
      if (config_fault[inst] !== (model_mismatch(inst) || model_fail_silent[inst])) begin
        report_error($sformatf(
                     "set %0d: o_config_fault %b in the clock of an upset of %s mask %h",
                     inst,
                     config_fault[inst],
                     TARGET_NAME[target],
                     mask
                     ));
      end
    end
    cycle();
    inject_force = 1'b0;  // released: the upset persists, as in an upset flop
    if (!fault_expected || fault_before[0]) return;
    all_silent = 1'b1;
    for (int inst = 0; inst < NUM_SETS; inst++) all_silent &= (fail_silent[inst] === 1'b1);
    if (all_silent) begin
      if (fail_silent_latency_max < 1) fail_silent_latency_max = 1;
      if (fail_silent_latency_min > 1) fail_silent_latency_min = 1;
    end
    for (
        int wait_clocks = 2; (wait_clocks <= FAIL_SILENT_WAIT_MAX) && !all_silent; wait_clocks++
    ) begin
      cycle();
      all_silent = 1'b1;
      for (int inst = 0; inst < NUM_SETS; inst++) all_silent &= (fail_silent[inst] === 1'b1);
      if (all_silent && (wait_clocks > fail_silent_latency_max)) begin
        fail_silent_latency_max = wait_clocks;
      end
    end
  endtask

  task automatic inject_upset(input int target, input int bit_index);
    inject_upset_mask(target, INJECT_MASK_W'(1) << bit_index);
  endtask

  // Bit range of value number value_index of a protected flop, counted from bit 0 (derived: the
  // six positions of 15 bits, then the prescaler; fields: 8 bits each; parity: one bit each)
  function automatic void value_bits(input int target, input int value_index, output int lsb,
                                     output int width);
    case (target)
      TARGET_DERIVED: begin
        lsb   = POS_W * value_index;
        width = (value_index < 6) ? POS_W : FIELD_W;
      end
      TARGET_FIELD_PARITY, TARGET_DERIVED_PARITY: begin
        lsb   = value_index;
        width = 1;
      end
      default: begin
        lsb   = FIELD_W * value_index;
        width = FIELD_W;
      end
    endcase
  endfunction

  // Two bits of one value flipped together keep its parity: only the plausibility check can see
  // the upset, and it must exactly when the model finds a relation broken; a repairing commit
  // follows each
  task automatic test_plausibility();
    int target;
    int num_values;
    int value_index;
    int lsb;
    int width;
    int first_bit;
    int second_bit;
    logic [INJECT_MASK_W-1:0] mask;
    bit undetected;
    injecting = 1'b1;
    set_conditions(1'b0, -1);
    for (int trial = 0; trial < PLAUSIBILITY_TRIALS; trial++) begin
      case (trial % 3)
        0: target = TARGET_ACTIVE;
        1: target = TARGET_ACTIVE_MODE;
        default: target = TARGET_DERIVED;
      endcase
      num_values  = (target == TARGET_DERIVED) ? 7 : TARGET_BITS[target] / FIELD_W;
      value_index = int'($urandom_range(0, num_values - 1));
      value_bits(target, value_index, lsb, width);
      first_bit = int'($urandom_range(0, width - 1));
      second_bit = (first_bit + int'($urandom_range(1, width - 1))) % width;
      mask = (INJECT_MASK_W'(1) << (lsb + first_bit)) | (INJECT_MASK_W'(1) << (lsb + second_bit));
      write_and_commit_cfg((trial % 4 == 0) ? param_set(trial % NUM_SETS) : random_legal_set(),
                           random_legal_mode(), '0);
      run_clocks(int'($urandom_range(0, 3)));
      // cfg's own checks of an intact active set cannot hold for an upset it cannot see: off
      // from the upset of a set that the model finds plausible until the repairing commit
      undetected = 1'b0;
      for (int inst = 0; inst < NUM_SETS; inst++) begin
        undetected |= !model_fault_now(
            model_active[inst] ^ ((target == TARGET_ACTIVE) ? mask[$bits(
                timing_t
            )-1:0] : '0),
            model_active_mode[inst] ^ ((target == TARGET_ACTIVE_MODE) ? mask[$bits(
                mode_cfg_t
            )-1:0] : '0),
            model_field_parity[inst],
            model_derived[inst] ^ ((target == TARGET_DERIVED) ? mask[$bits(
                timing_derived_t
            )-1:0] : '0),
            model_derived_parity_r[inst]
        );
      end
      if (undetected) $assertoff(0, tb_cfg.g_dut);
      inject_upset_mask(target, mask);
      if (model_mismatch(0)) plausibility_faults++;
      else plausibility_passes++;
      run_clocks(int'($urandom_range(2, 8)));
      write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
      if (undetected) $asserton(0, tb_cfg.g_dut);
    end
    run_clocks(STEADY_CLOCKS);
    injecting = 1'b0;
  endtask

  // Every bit of every protected flop in turn: fault at once, fail-silent one clock later, no
  // second fault event while it persists, held through a refused commit, a second upset and a
  // repairing one, cleared by an accepted commit or by reset
  task automatic test_upsets();
    int other_target;
    injecting = 1'b1;
    set_conditions(1'b0, -1);
    for (int pass = 0; pass < UPSET_PASSES; pass++) begin
      for (int target = 0; target < NUM_TARGETS; target++) begin
        for (int bit_index = 0; bit_index < TARGET_BITS[target]; bit_index++) begin
          // A random active set, committed and settled, with nothing pending
          write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
          run_clocks(int'($urandom_range(0, 3)));
          inject_upset(target, bit_index);
          run_clocks(int'($urandom_range(2, 6)));
          case ((bit_index + pass) % 4)
            0: begin
              // A refused commit leaves fail-silent set
              write_and_commit_cfg(random_any_set(), random_any_mode(), FIELD_PARITY_W'(1));
            end
            1: begin
              // The same bit flipped back: the parity agrees again, fail-silent holds
              inject_upset(target, bit_index);
              run_clocks(int'($urandom_range(1, 4)));
            end
            2: begin
              // A second upset elsewhere raises no second fault event
              other_target = int'($urandom_range(0, NUM_TARGETS - 1));
              inject_upset(other_target, int'($urandom_range(0, TARGET_BITS[other_target] - 1)));
              run_clocks(int'($urandom_range(1, 4)));
            end
            default: run_clocks(int'($urandom_range(10, 30)));
          endcase
          if (bit_index % 3 == 2) begin
            apply_reset(int'($urandom_range(1, 2)));
            run_clocks(2);
          end else begin
            write_and_commit_cfg(random_legal_set(), random_legal_mode(), '0);
          end
        end
      end
    end
    run_clocks(STEADY_CLOCKS);
    injecting = 1'b0;
  endtask

  // Random traffic: writes of legal and illegal sets, modes and parities, conditions toggling,
  // occasional resets; no upset, so no configuration fault
  task automatic test_random_traffic();
    int bit_end_period;
    int bit_phase;
    bit_end_period = 16;
    bit_phase = 0;
    bus_idle = 1'b0;
    rx_level = RECESSIVE;
    rx_pending = 1'b0;
    spi_busy = 1'b0;
    for (int clock_index = 0; clock_index < RANDOM_CLOCKS; clock_index++) begin
      bit_phase++;
      if (bit_phase >= bit_end_period) begin
        bit_phase = 0;
        bit_end_period = int'($urandom_range(1, 40));
      end
      bit_end = (bit_phase == 0);
      if ($urandom_range(0, PER_MILLE - 1) < 20) bus_idle = !bus_idle;
      if ($urandom_range(0, PER_MILLE - 1) < 30) rx_level = !rx_level;
      rx_pending = ($urandom_range(0, PER_MILLE - 1) < 100);
      if ($urandom_range(0, PER_MILLE - 1) < 15) spi_busy = !spi_busy;
      if ($urandom_range(0, PER_MILLE - 1) < 8) begin
        case ($urandom_range(
            0, 3
        ))
          0: write_shadow(random_any_set(), $urandom_range(0, 3) != 0);
          1: write_shadow_cfg(random_any_set(), random_any_mode(), '0, $urandom_range(0, 3) != 0);
          2: begin
            write_shadow_cfg(random_any_set(), random_any_mode(), FIELD_PARITY_W'(($urandom_range(
                             0, 3) == 0) ? $urandom : 0), $urandom_range(0, 3) != 0);
          end
          default: begin
            write_shadow_cfg(random_legal_set(), random_legal_mode(), '0, $urandom_range(0, 3
                             ) != 0);
          end
        endcase
      end else if ($urandom_range(0, 100 * PER_MILLE - 1) < 20) begin
        apply_reset(int'($urandom_range(1, 2)));
      end else begin
        cycle();
      end
    end
    set_conditions(1'b0, -1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = !clk;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    commits_seen = 0;
    refusals_seen = 0;
    commit_latency_min = 1 << 30;
    commit_latency_at_ready = 0;
    shadow_valid_latency_max = 0;
    upsets_injected = 0;
    fail_silent_latency_max = 0;
    fail_silent_latency_min = 1 << 30;
    false_fault_clocks = 0;
    default_set_clocks = 0;
    plausibility_faults = 0;
    plausibility_passes = 0;
    fault_free_clocks = 0;
    clock_count = 0;
    checking = 1'b0;
    in_reset = 1'b0;
    injecting = 1'b0;
    last_write_clock = -1;
    shadow_change_clock = 0;
    shadow_written = 1'b0;
    set_conditions(1'b0, -1);
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      shadow[inst] = param_set(inst);
      shadow_mode[inst] = MODE_CFG_RESET;
      shadow_parity[inst] = model_fields_parity(param_set(inst), MODE_CFG_RESET);
      model_reset_set(inst);
    end
    rst_n = 1'b0;  // reset from power-up; the flops start from random values
    apply_reset(START_RESET_CLOCKS + int'($urandom_range(0, 2)));
    run_clocks(STEADY_CLOCKS);
    test_reset_values();
    test_withhold_each();
    test_early_condition();
    test_ready_exact();
    test_busy_waits();
    test_refusal_boundaries();
    test_mode_and_sam();
    test_parity_refusal();
    test_two_writes();
    test_random_legal();
    test_reset_in_operation();
    test_upsets();
    test_plausibility();
    test_random_traffic();
    run_clocks(STEADY_CLOCKS);
    $display("tb_cfg: commits %0d, refusals %0d", commits_seen, refusals_seen);
    $display("FIGURE tb_cfg write_to_commit_min=%0d clocks target=%0d commits_at_ready=%0d",
             commit_latency_min, READY_CLOCKS, commit_latency_at_ready);
    $display("FIGURE tb_cfg shadow_valid_latency_max=%0d clocks", shadow_valid_latency_max);
    $display("FIGURE tb_cfg upset_to_fail_silent=%0d..%0d clocks target=1 upsets=%0d",
             fail_silent_latency_min, fail_silent_latency_max, upsets_injected);
    $display("FIGURE tb_cfg false_fault_clocks=%0d target=0 of %0d clocks checked",
             false_fault_clocks, fault_free_clocks);
    $display("FIGURE tb_cfg parity_keeping_upsets caught=%0d passed=%0d (set 0)",
             plausibility_faults, plausibility_passes);
    $display("FIGURE tb_cfg default_set_clocks=%0d", default_set_clocks);
    $display("RESULT tb_cfg cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_cfg: %0d errors", errors);
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_cfg: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Strobes never together, and only with a set pending; the fault event comes with fail-silent,
  // and fail-silent is a configuration fault
  for (genvar inst = 0; inst < NUM_SETS; inst++) begin : g_assert
    logic pending_seen;
    logic commit_seen;
    logic refused_seen;
    logic fail_silent_seen;
    logic fault_set_seen;
    logic fault_seen;
    assign pending_seen = pending[inst];
    assign commit_seen = commit[inst];
    assign refused_seen = refused[inst];
    assign fail_silent_seen = fail_silent[inst];
    assign fault_set_seen = config_fault_set[inst];
    assign fault_seen = config_fault[inst];
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        !(commit_seen && refused_seen))
    else $error("set %0d: o_commit and o_refused together", inst);
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        (commit_seen || refused_seen) |-> $past(
        pending_seen
    ))
    else $error("set %0d: commit strobe without a pending set", inst);
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        fault_set_seen |-> fail_silent_seen)
    else $error("set %0d: o_config_fault_set without o_fail_silent", inst);
    assert property (@(posedge clk) disable iff (!rst_n || !checking)
        fail_silent_seen |-> fault_seen)
    else $error("set %0d: o_fail_silent without o_config_fault", inst);
  end

endmodule
