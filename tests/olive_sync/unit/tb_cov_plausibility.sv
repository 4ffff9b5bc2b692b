// Unit test of the plausibility check of olive_sync_cfg: double bit flips, which parity cannot see,
// in every active field and derived value, against the relations of the specification's table;
// fail-silent entry, the fault event, recovery by an accepted commit (one over an upset in its own
// clock) and by reset in operation.
`timescale 1ns / 1ps
module tb_cov_plausibility;
  import olive_sync_pkg::*;

  localparam realtime HALF_PERIOD_NS = 12.5;
  localparam realtime CHECK_AFTER_NS = 1.0;
  localparam int RESET_CLOCKS = 3;
  localparam int READY_WAIT_CLOCKS = 12;  // derived values are ready 11 clocks after a write
  localparam int RANDOM_FLIPS = 400;
  localparam int NUM_TARGETS = 14;
  localparam int LONGEST_BIT_LAST = 16574;  // last clock of the longest legal bit
  localparam int MAX_PRINTED_ERRORS = 20;

  // Flip targets: the five timing fields, mode and SAM, then the seven derived values
  localparam int T_PRESCALER = 0;
  localparam int T_PROP_SEG = 1;
  localparam int T_PHASE_SEG1 = 2;
  localparam int T_PHASE_SEG2 = 3;
  localparam int T_SJW = 4;
  localparam int T_MODE = 5;
  localparam int T_SAM = 6;
  localparam int T_D_PRESCALER = 7;
  localparam int T_PS1_START = 8;
  localparam int T_SP_POS = 9;
  localparam int T_BIT_LAST = 10;
  localparam int T_SJW_CLKS = 11;
  localparam int T_SAM_FIRST = 12;
  localparam int T_SAM_SECOND = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  timing_t shadow;
  mode_cfg_t shadow_mode;
  logic [FIELD_PARITY_W-1:0] shadow_parity;
  logic shadow_written = 1'b0;
  logic bit_end = 1'b0;
  logic bus_idle = 1'b0;
  timing_t active;
  mode_cfg_t active_mode;
  timing_derived_t derived;
  timing_derived_t run_derived;
  op_mode_e mode;
  op_mode_e run_mode;
  logic sam;
  logic run_sam;
  logic pending;
  logic shadow_valid;
  logic commit;
  logic refused;
  logic fail_silent;
  logic config_fault_set;
  logic config_fault;

  int cases = 0;
  int errors = 0;
  int seed = 1;
  int caught = 0;
  int passed_check = 0;

  always #(HALF_PERIOD_NS) clk = ~clk;

  olive_sync_cfg u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_shadow(shadow),
      .i_shadow_mode(shadow_mode),
      .i_shadow_parity(shadow_parity),
      .i_shadow_written(shadow_written),
      .i_bit_end(bit_end),
      .i_bus_idle(bus_idle),
      .i_spi_busy(1'b0),
      .i_rx_pending(1'b0),
      .i_rx_level(1'b1),
      .o_active(active),
      .o_active_mode(active_mode),
      .o_derived(derived),
      .o_mode(mode),
      .o_sam(sam),
      .o_run_derived(run_derived),
      .o_run_mode(run_mode),
      .o_run_sam(run_sam),
      .o_pending(pending),
      .o_shadow_valid(shadow_valid),
      .o_commit(commit),
      .o_refused(refused),
      .o_fail_silent(fail_silent),
      .o_config_fault_set(config_fault_set),
      .o_config_fault(config_fault)
  );

  task automatic check(input logic condition, input string text);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $realtime, text);
    end
  endtask

  // Odd parity as the specification defines it: the bit makes the count of ones odd
  function automatic logic odd_parity(input logic [FIELD_W-1:0] value);
    return ~^value;
  endfunction

  // The specification's plausibility table, row by row, in integers so that nothing wraps
  function automatic bit plausible_model(input timing_t fields, input mode_cfg_t mode_fields,
                                         input timing_derived_t values);
    int prescaler_field = int'(fields.prescaler);
    int prop_seg = int'(fields.prop_seg);
    int phase_seg1 = int'(fields.phase_seg1);
    int phase_seg2 = int'(fields.phase_seg2);
    int sjw = int'(fields.sjw);
    int quantum = int'(values.prescaler);
    int ps1_start = int'(values.ps1_start);
    int sp_pos = int'(values.sp_pos);
    int bit_last = int'(values.bit_last);
    int sjw_clks = int'(values.sjw_clks);
    int sam_first = int'(values.sam_first_pos);
    int sam_second = int'(values.sam_second_pos);
    bit rows_ok = 1'b1;
    rows_ok &= (prescaler_field >= 1) && (prescaler_field <= 255) && (prop_seg >= 1) &&
        (prop_seg <= 32) && (phase_seg1 >= 1) && (phase_seg1 <= 16) && (phase_seg2 >= 2) &&
        (phase_seg2 <= 16) && (sjw >= 1) && (sjw <= 16);
    rows_ok &= (sjw <= phase_seg2);
    rows_ok &= (int'(mode_fields.mode) <= 3) && (int'(mode_fields.sam) <= 1);
    rows_ok &= (quantum == prescaler_field);
    rows_ok &= (2 * quantum <= ps1_start);
    rows_ok &= (ps1_start + quantum <= sp_pos);
    rows_ok &= (quantum <= sam_first);
    rows_ok &= (sam_first + quantum == sam_second);
    rows_ok &= (sam_second + quantum == sp_pos);
    rows_ok &= (sp_pos + 2 * quantum <= bit_last + 1);
    rows_ok &= (bit_last <= LONGEST_BIT_LAST);
    rows_ok &= (quantum <= sjw_clks);
    rows_ok &= (sp_pos + sjw_clks <= bit_last + 1);
    rows_ok &= (ps1_start <= 33 * quantum);
    rows_ok &= (sp_pos <= ps1_start + 16 * quantum);
    rows_ok &= (bit_last + 1 <= sp_pos + 16 * quantum);
    rows_ok &= (sjw_clks <= 16 * quantum);
    return rows_ok;
  endfunction

  // Two distinct bits of a value of the given width
  function automatic int flip_mask(input int first_bit, input int second_bit);
    return (1 << first_bit) | (1 << second_bit);
  endfunction

  function automatic int target_width(input int target);
    return (target <= T_D_PRESCALER) ? FIELD_W : POS_W;
  endfunction

  // The active flops as they would be after the flip
  task automatic flipped_state(input int target, input int mask, output timing_t fields,
                               output mode_cfg_t mode_fields, output timing_derived_t values);
    fields = u_dut.active_r;
    mode_fields = u_dut.active_mode_r;
    values = u_dut.derived_r;
    case (target)
      T_PRESCALER: fields.prescaler ^= FIELD_W'(mask);
      T_PROP_SEG: fields.prop_seg ^= FIELD_W'(mask);
      T_PHASE_SEG1: fields.phase_seg1 ^= FIELD_W'(mask);
      T_PHASE_SEG2: fields.phase_seg2 ^= FIELD_W'(mask);
      T_SJW: fields.sjw ^= FIELD_W'(mask);
      T_MODE: mode_fields.mode ^= FIELD_W'(mask);
      T_SAM: mode_fields.sam ^= FIELD_W'(mask);
      T_D_PRESCALER: values.prescaler ^= FIELD_W'(mask);
      T_PS1_START: values.ps1_start ^= POS_W'(mask);
      T_SP_POS: values.sp_pos ^= POS_W'(mask);
      T_BIT_LAST: values.bit_last ^= POS_W'(mask);
      T_SJW_CLKS: values.sjw_clks ^= POS_W'(mask);
      T_SAM_FIRST: values.sam_first_pos ^= POS_W'(mask);
      default: values.sam_second_pos ^= POS_W'(mask);
    endcase
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(!fail_silent && !config_fault, "reset leaves no configuration fault");
  endtask

  // One double flip, forced for one clock and released (the flops keep the values, as flops hit by
  // an upset do): the fault now, fail-silent and the event one clock later, exactly when the
  // flipped set fails a row of the table
  task automatic flip_and_check(input int target, input int mask, input string name,
                                input bit directed = 1'b1);
    timing_t fields;
    mode_cfg_t mode_fields;
    timing_derived_t values;
    bit expect_fault;
    flipped_state(target, mask, fields, mode_fields, values);
    expect_fault = !plausible_model(fields, mode_fields, values);
    // A flip that keeps every relation is the specification's known limit: it goes unseen, and the
    // unit's own assertions, which assume an intact set when no fault is reported, would stop the
    // run. It is counted and not injected.
    if (!expect_fault) begin
      check(!directed, $sformatf("%s: the directed flip breaks no relation of the table", name));
      passed_check++;
      return;
    end
    check(!fail_silent && !config_fault, $sformatf("%s: no fault before the flip", name));
    force u_dut.active_r = fields;
    force u_dut.active_mode_r = mode_fields;
    force u_dut.derived_r = values;
    #(CHECK_AFTER_NS);
    check(config_fault, $sformatf("%s mask 0x%04h: no fault now", name, mask));
    @(posedge clk);
    #(CHECK_AFTER_NS);
    check(fail_silent, $sformatf("%s mask 0x%04h: fail-silent not entered", name, mask));
    check(config_fault_set, $sformatf("%s: no fault event", name));
    @(negedge clk);
    release u_dut.active_r;
    release u_dut.active_mode_r;
    release u_dut.derived_r;
    @(posedge clk);
    #(CHECK_AFTER_NS);
    check(!config_fault_set, $sformatf("%s: the fault event is one clock wide", name));
    check(fail_silent, $sformatf("%s: fail-silent holds", name));
    caught++;
  endtask

  // Recovery: the host rewrites the default set and it commits at an idle bit end
  // With upset_in_commit_clock, a single flip of the active prescaler lands in the commit clock
  // itself: the commit replaces the faulty set and no CONFIG_FAULT is raised
  task automatic commit_default_set(input bit upset_in_commit_clock = 1'b0);
    timing_t fields;
    @(negedge clk);
    shadow_written = 1'b1;
    @(negedge clk);
    shadow_written = 1'b0;
    repeat (READY_WAIT_CLOCKS) @(negedge clk);
    bit_end  = 1'b1;
    bus_idle = 1'b1;
    if (upset_in_commit_clock) begin
      fields = u_dut.active_r;
      fields.prescaler ^= FIELD_W'(1);
      force u_dut.active_r = fields;
      #(CHECK_AFTER_NS);
      check(config_fault, "a single flip is a fault now");
      // Released before the edge: the flop keeps the flip until the commit loads it
      #(HALF_PERIOD_NS - 2 * CHECK_AFTER_NS);
      release u_dut.active_r;
    end
    @(posedge clk);
    #(CHECK_AFTER_NS);
    check(commit, "the rewritten default set is committed");
    check(!fail_silent, "an accepted commit clears fail-silent");
    check(!config_fault_set, "no CONFIG_FAULT event at an accepted commit");
    check(!config_fault, "the committed set is intact");
    @(negedge clk);
    bit_end  = 1'b0;
    bus_idle = 1'b0;
  endtask

  initial begin
    int first_bit;
    int second_bit;
    int target;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    shadow = timing_t'{
        FIELD_W'(DEFAULT_PRESCALER),
        FIELD_W'(DEFAULT_PROP_SEG),
        FIELD_W'(DEFAULT_PHASE_SEG1),
        FIELD_W'(DEFAULT_PHASE_SEG2),
        FIELD_W'(DEFAULT_SJW)
    };
    shadow_mode = '0;
    shadow_parity = {
      odd_parity(shadow_mode.sam),
      odd_parity(shadow_mode.mode),
      odd_parity(shadow.sjw),
      odd_parity(shadow.phase_seg2),
      odd_parity(shadow.phase_seg1),
      odd_parity(shadow.prop_seg),
      odd_parity(shadow.prescaler)
    };
    apply_reset();
    check(plausible_model(active, active_mode, derived), "the default set is plausible");

    // Directed: one relation of the table broken in each class, parity intact
    flip_and_check(T_SP_POS, flip_mask(1, 2), "sp_pos 65 -> 71, rows 9 and 13");
    apply_reset();
    flip_and_check(T_PROP_SEG, flip_mask(4, 5), "PROP_SEG 8 -> 56, range");
    apply_reset();
    flip_and_check(T_SJW, flip_mask(2, 3), "SJW 3 -> 15, SJW > PHASE_SEG2");
    apply_reset();
    flip_and_check(T_MODE, flip_mask(3, 4), "MODE 0 -> 24, illegal code");
    apply_reset();
    flip_and_check(T_D_PRESCALER, flip_mask(0, 1), "derived P 5 -> 6, row 4");
    // This one recovers by an accepted commit instead of reset
    commit_default_set();
    check(plausible_model(active, active_mode, derived), "the committed set is plausible");
    commit_default_set(1'b1);

    // Random double flips on the fixed seed; each recovers by reset in operation
    repeat (RANDOM_FLIPS) begin
      apply_reset();
      target = $urandom_range(NUM_TARGETS - 1);
      first_bit = $urandom_range(target_width(target) - 1);
      second_bit = (first_bit + 1 + $urandom_range(target_width(target) - 2)) %
          target_width(target);
      flip_and_check(target, flip_mask(first_bit, second_bit), $sformatf(
                     "random target %0d bits %0d,%0d", target, first_bit, second_bit), 1'b0);
    end
    apply_reset();

    $display("FIGURE tb_cov_plausibility double_flips=%0d caught=%0d unseen_known_limit=%0d",
             RANDOM_FLIPS + 5, caught, passed_check);
    $display("RESULT tb_cov_plausibility cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_cov_plausibility failed");
  end

  // Assertions
  a_fault_event_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) config_fault_set |=> !config_fault_set);

endmodule
