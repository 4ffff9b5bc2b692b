// Configuration model shared by the unit benches of cfg, regs and the configuration upsets,
// written from the specification: legality, odd parity, derived values, plausibility of an
// active set, and random sets and modes.
package olive_sync_tb_cfg_model;
  import olive_sync_pkg::*;

  localparam int FIELD_MAX_VALUE = 255;
  localparam int LONGEST_BIT_LAST = 16574;  // last position of the longest legal bit

  // Parameter sets of the benches: the default, the longest legal bit, and the shortest
  localparam int NUM_PARAM_SETS = 3;
  localparam int SET_PRESCALER[NUM_PARAM_SETS] = '{DEFAULT_PRESCALER, 255, 1};
  localparam int SET_PROP_SEG[NUM_PARAM_SETS] = '{DEFAULT_PROP_SEG, 32, 1};
  localparam int SET_PHASE_SEG1[NUM_PARAM_SETS] = '{DEFAULT_PHASE_SEG1, 16, 1};
  localparam int SET_PHASE_SEG2[NUM_PARAM_SETS] = '{DEFAULT_PHASE_SEG2, 16, 2};
  localparam int SET_SJW[NUM_PARAM_SETS] = '{DEFAULT_SJW, 16, 2};

  function automatic timing_t param_set(input int set_index);
    return timing_from_ints(
        SET_PRESCALER[set_index],
        SET_PROP_SEG[set_index],
        SET_PHASE_SEG1[set_index],
        SET_PHASE_SEG2[set_index],
        SET_SJW[set_index]
    );
  endfunction

  // Odd parity: value and parity bit together hold an odd number of ones
  function automatic logic odd_parity(input logic [31:0] value);
    return !(^value);
  endfunction

  function automatic bit model_fields_in_range(input timing_t timing);
    return (timing.prescaler >= PRESCALER_MIN) && (timing.prescaler <= PRESCALER_MAX)
        && (timing.prop_seg >= PROP_SEG_MIN) && (timing.prop_seg <= PROP_SEG_MAX)
        && (timing.phase_seg1 >= PHASE_SEG1_MIN) && (timing.phase_seg1 <= PHASE_SEG1_MAX)
        && (timing.phase_seg2 >= PHASE_SEG2_MIN) && (timing.phase_seg2 <= PHASE_SEG2_MAX)
        && (timing.sjw >= SJW_MIN) && (timing.sjw <= SJW_MAX);
  endfunction

  function automatic bit model_legal(input timing_t timing);
    return model_fields_in_range(timing) && (timing.sjw <= timing.phase_seg2);
  endfunction

  // Mode codes 0..3 and triple sampling 0..1 are accepted
  function automatic bit model_mode_legal(input mode_cfg_t mode_cfg);
    return (int'(mode_cfg.mode) <= 3) && (int'(mode_cfg.sam) <= 1);
  endfunction

  function automatic logic [FIELD_PARITY_W-1:0] model_fields_parity(input timing_t timing,
                                                                    input mode_cfg_t mode_cfg);
    return {
      odd_parity(32'(mode_cfg.sam)),
      odd_parity(32'(mode_cfg.mode)),
      odd_parity(32'(timing.sjw)),
      odd_parity(32'(timing.phase_seg2)),
      odd_parity(32'(timing.phase_seg1)),
      odd_parity(32'(timing.prop_seg)),
      odd_parity(32'(timing.prescaler))
    };
  endfunction

  function automatic logic [DERIVED_PARITY_W-1:0] model_derived_parity(
      input timing_derived_t value);
    return {
      odd_parity(32'(value.sam_second_pos)),
      odd_parity(32'(value.sam_first_pos)),
      odd_parity(32'(value.sjw_clks)),
      odd_parity(32'(value.bit_last)),
      odd_parity(32'(value.sp_pos)),
      odd_parity(32'(value.ps1_start)),
      odd_parity(32'(value.prescaler))
    };
  endfunction

  // A shadow set is accepted when every field is legal and its stored parity matches its fields
  function automatic bit model_accepts(input timing_t timing, input mode_cfg_t mode_cfg,
                                       input logic [FIELD_PARITY_W-1:0] parity);
    return model_legal(timing) && model_mode_legal(mode_cfg) &&
        (parity == model_fields_parity(timing, mode_cfg));
  endfunction

  // Products written out in integers, independent of the package's constant helper
  function automatic timing_derived_t model_derive(input timing_t timing);
    timing_derived_t result;
    int prescaler_clks;
    int quanta_to_ps1;
    int quanta_to_sp;
    int quanta_per_bit;
    prescaler_clks = int'(timing.prescaler);
    quanta_to_ps1 = 1 + int'(timing.prop_seg);
    quanta_to_sp = quanta_to_ps1 + int'(timing.phase_seg1);
    quanta_per_bit = quanta_to_sp + int'(timing.phase_seg2);
    result.prescaler = timing.prescaler;
    result.ps1_start = POS_W'(quanta_to_ps1 * prescaler_clks);
    result.sp_pos = POS_W'(quanta_to_sp * prescaler_clks);
    result.bit_last = POS_W'(quanta_per_bit * prescaler_clks - 1);
    result.sjw_clks = POS_W'(int'(timing.sjw) * prescaler_clks);
    result.sam_first_pos = POS_W'((quanta_to_sp - 2) * prescaler_clks);
    result.sam_second_pos = POS_W'((quanta_to_sp - 1) * prescaler_clks);
    return result;
  endfunction

  // The relations every accepted set satisfies, one per row of the specification's plausibility
  // table, in integers so that no sum wraps
  function automatic bit model_plausible(input timing_t active, input mode_cfg_t active_mode,
                                         input timing_derived_t derived);
    int prescaler_clks;
    int ps1_start;
    int sp_pos;
    int bit_end;  // bit_last + 1, the bit length
    int sjw_clks;
    int sam_first;
    int sam_second;
    bit rows[17];  // rows[k] is row k + 1 of the table
    prescaler_clks = int'(derived.prescaler);
    ps1_start = int'(derived.ps1_start);
    sp_pos = int'(derived.sp_pos);
    bit_end = int'(derived.bit_last) + 1;
    sjw_clks = int'(derived.sjw_clks);
    sam_first = int'(derived.sam_first_pos);
    sam_second = int'(derived.sam_second_pos);
    rows[0] = model_fields_in_range(active);
    rows[1] = (active.sjw <= active.phase_seg2);
    rows[2] = model_mode_legal(active_mode);
    rows[3] = (derived.prescaler == active.prescaler);
    rows[4] = (2 * prescaler_clks <= ps1_start);
    rows[5] = (ps1_start + prescaler_clks <= sp_pos);
    rows[6] = (prescaler_clks <= sam_first);
    rows[7] = (sam_first + prescaler_clks == sam_second);
    rows[8] = (sam_second + prescaler_clks == sp_pos);
    rows[9] = (sp_pos + 2 * prescaler_clks <= bit_end);
    rows[10] = (bit_end - 1 <= LONGEST_BIT_LAST);
    rows[11] = (prescaler_clks <= sjw_clks);
    rows[12] = (sp_pos + sjw_clks <= bit_end);
    rows[13] = (ps1_start <= 33 * prescaler_clks);
    rows[14] = (sp_pos <= ps1_start + 16 * prescaler_clks);
    rows[15] = (bit_end <= sp_pos + 16 * prescaler_clks);
    rows[16] = (sjw_clks <= 16 * prescaler_clks);
    foreach (rows[row]) if (!rows[row]) return 1'b0;
    return 1'b1;
  endfunction

  // A configuration fault now: a parity mismatch of the active flops or a failed plausibility
  function automatic bit model_fault_now(input timing_t active, input mode_cfg_t active_mode,
                                         input logic [FIELD_PARITY_W-1:0] field_parity,
                                         input timing_derived_t derived,
                                         input logic [DERIVED_PARITY_W-1:0] derived_parity);
    return (model_fields_parity(active, active_mode) != field_parity) ||
        (model_derived_parity(derived) != derived_parity) ||
        !model_plausible(active, active_mode, derived);
  endfunction

  function automatic string timing_text(input timing_t timing);
    return $sformatf(
        "{P=%0d PROP=%0d PS1=%0d PS2=%0d SJW=%0d}",
        timing.prescaler,
        timing.prop_seg,
        timing.phase_seg1,
        timing.phase_seg2,
        timing.sjw
    );
  endfunction

  function automatic string mode_text(input mode_cfg_t mode_cfg);
    return $sformatf("{MODE=%0d SAM=%0d}", mode_cfg.mode, mode_cfg.sam);
  endfunction

  function automatic string derived_text(input timing_derived_t value);
    return $sformatf(
        "{P=%0d ps1_start=%0d sp_pos=%0d bit_last=%0d sjw_clks=%0d sam_first=%0d sam_second=%0d}",
        value.prescaler,
        value.ps1_start,
        value.sp_pos,
        value.bit_last,
        value.sjw_clks,
        value.sam_first_pos,
        value.sam_second_pos
    );
  endfunction

  function automatic timing_t random_legal_set();
    timing_t timing;
    timing.prescaler = FIELD_W'($urandom_range(PRESCALER_MIN, PRESCALER_MAX));
    timing.prop_seg = FIELD_W'($urandom_range(PROP_SEG_MIN, PROP_SEG_MAX));
    timing.phase_seg1 = FIELD_W'($urandom_range(PHASE_SEG1_MIN, PHASE_SEG1_MAX));
    timing.phase_seg2 = FIELD_W'($urandom_range(PHASE_SEG2_MIN, PHASE_SEG2_MAX));
    timing.sjw = FIELD_W'($urandom_range(SJW_MIN, int'(timing.phase_seg2)));
    return timing;
  endfunction

  function automatic timing_t random_any_set();
    timing_t timing;
    if ($urandom_range(0, 1) == 0) return random_legal_set();
    timing = random_legal_set();
    case ($urandom_range(
        0, 5
    ))
      0: timing.prescaler = 8'd0;
      1: timing.prop_seg = FIELD_W'($urandom_range(PROP_SEG_MAX + 1, FIELD_MAX_VALUE));
      2: timing.phase_seg1 = FIELD_W'($urandom_range(0, 1) ? 0 : $urandom_range(17, 255));
      3: timing.phase_seg2 = FIELD_W'($urandom_range(0, 1));
      4: timing.sjw = FIELD_W'($urandom_range(int'(timing.phase_seg2) + 1, FIELD_MAX_VALUE));
      default: begin
        timing.prescaler = FIELD_W'($urandom);
        timing.prop_seg = FIELD_W'($urandom);
        timing.phase_seg1 = FIELD_W'($urandom);
        timing.phase_seg2 = FIELD_W'($urandom);
        timing.sjw = FIELD_W'($urandom);
      end
    endcase
    return timing;
  endfunction

  function automatic mode_cfg_t random_legal_mode();
    mode_cfg_t mode_cfg;
    mode_cfg.mode = FIELD_W'($urandom_range(0, 3));
    mode_cfg.sam  = FIELD_W'($urandom_range(0, 1));
    return mode_cfg;
  endfunction

  // Mostly legal; otherwise a mode code 4..255 or a triple-sampling value 2..255, or both
  function automatic mode_cfg_t random_any_mode();
    mode_cfg_t mode_cfg;
    mode_cfg = random_legal_mode();
    case ($urandom_range(
        0, 5
    ))
      0: mode_cfg.mode = FIELD_W'($urandom_range(4, FIELD_MAX_VALUE));
      1: mode_cfg.sam = FIELD_W'($urandom_range(2, FIELD_MAX_VALUE));
      2: mode_cfg = mode_cfg_t'(16'($urandom));
      default: ;
    endcase
    return mode_cfg;
  endfunction

endpackage

// An upset of one configuration flop: forced to its value with the bits of MASK inverted, then
// released by the caller after a clock; the flop keeps that value, as after a single-event upset
`define OLIVE_SYNC_TB_UPSET(FLOP, HOLD, MASK) \
  begin \
    HOLD = FLOP ^ $bits(FLOP)'(MASK); \
    force FLOP = HOLD; \
  end
