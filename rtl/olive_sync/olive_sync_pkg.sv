// olive_sync shared definitions: widths, legal ranges, defaults, register map, state and
// action types, and the timing-configuration structures.
package olive_sync_pkg;

  // CAN line levels
  localparam logic RECESSIVE = 1'b1;
  localparam logic DOMINANT = 1'b0;

  // Widths. The longest legal bit is 65 quanta x 255 clocks = 16 575 clocks.
  localparam int FIELD_W = 8;
  localparam int POS_W = 15;
  localparam int PHASE_W = 16;
  localparam int ADDR_W = 7;
  localparam int DATA_W = 8;
  localparam int SYNC_STAGES = 2;
  localparam int COUNT16_W = 16;
  localparam int COUNT8_W = 8;
  localparam int LOOP_DELAY_W = 16;

  // Legal ranges of the five timing fields
  localparam int PRESCALER_MIN = 1;
  localparam int PRESCALER_MAX = 255;
  localparam int PROP_SEG_MIN = 1;
  localparam int PROP_SEG_MAX = 32;
  localparam int PHASE_SEG1_MIN = 1;
  localparam int PHASE_SEG1_MAX = 16;
  localparam int PHASE_SEG2_MIN = 2;
  localparam int PHASE_SEG2_MAX = 16;
  localparam int SJW_MIN = 1;
  localparam int SJW_MAX = 16;

  // The longest legal bit in clocks and its last position: no bit runs beyond it, whatever the
  // derived values say
  localparam int BIT_CLKS_MAX = PRESCALER_MAX * (1 + PROP_SEG_MAX + PHASE_SEG1_MAX + PHASE_SEG2_MAX);
  localparam logic [POS_W-1:0] POS_LAST_MAX = POS_W'(BIT_CLKS_MAX - 1);

  // Defaults: the 500 kbit/s set, 125 ns quantum, 16 quanta, sample point 81.25 %
  localparam int DEFAULT_PRESCALER = 5;
  localparam int DEFAULT_PROP_SEG = 8;
  localparam int DEFAULT_PHASE_SEG1 = 4;
  localparam int DEFAULT_PHASE_SEG2 = 3;
  localparam int DEFAULT_SJW = 3;
  localparam int DEFAULT_DOM_TIMEOUT_CLKS = 40000;
  localparam int DEFAULT_SPI_MAX_BYTES = 8;

  // Parameter limits outside the timing fields
  localparam int DOM_TIMEOUT_MIN = 16;
  localparam int DOM_TIMEOUT_MAX = 1048575;
  localparam int SPI_MAX_BYTES_LIMIT = 8;

  // Bus monitor thresholds, in consecutive recessive sample values
  localparam int HS_ENABLE_BITS = 10;
  localparam int BUS_IDLE_BITS = 11;

  // Identification
  localparam logic [DATA_W-1:0] ID_VALUE = 8'h5C;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 8'h10;

  // SPI command byte
  localparam int CMD_WRITE_BIT = 7;

  // Register addresses
  localparam logic [ADDR_W-1:0] ADDR_ID = 7'h00;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 7'h01;
  localparam logic [ADDR_W-1:0] ADDR_CONTROL = 7'h02;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 7'h03;
  localparam logic [ADDR_W-1:0] ADDR_FLAGS = 7'h04;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_MASK = 7'h05;
  localparam logic [ADDR_W-1:0] ADDR_FLAGS2 = 7'h06;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_MASK2 = 7'h07;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_PRESCALER = 7'h08;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_PROP_SEG = 7'h09;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_PHASE_SEG1 = 7'h0A;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_PHASE_SEG2 = 7'h0B;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_SJW = 7'h0C;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_MODE = 7'h0D;
  localparam logic [ADDR_W-1:0] ADDR_SHADOW_SAM = 7'h0E;
  localparam logic [ADDR_W-1:0] ADDR_STATUS2 = 7'h0F;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_PRESCALER = 7'h10;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_PROP_SEG = 7'h11;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_PHASE_SEG1 = 7'h12;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_PHASE_SEG2 = 7'h13;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_SJW = 7'h14;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_MODE = 7'h15;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_SAM = 7'h16;
  localparam logic [ADDR_W-1:0] ADDR_BIT_ERROR_COUNT_LO = 7'h18;
  localparam logic [ADDR_W-1:0] ADDR_BIT_ERROR_COUNT_HI = 7'h19;
  localparam logic [ADDR_W-1:0] ADDR_RESYNC_LIMITED_COUNT_LO = 7'h1A;
  localparam logic [ADDR_W-1:0] ADDR_RESYNC_LIMITED_COUNT_HI = 7'h1B;
  localparam logic [ADDR_W-1:0] ADDR_SPI_DROP_COUNT = 7'h1C;
  localparam logic [ADDR_W-1:0] ADDR_CONFIG_REFUSED_COUNT = 7'h1D;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_LAST_LO = 7'h1E;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_LAST_HI = 7'h1F;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_MAX_LO = 7'h20;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_MAX_HI = 7'h21;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_LATE_MAX_LO = 7'h22;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_LATE_MAX_HI = 7'h23;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_EARLY_MAX_LO = 7'h24;
  localparam logic [ADDR_W-1:0] ADDR_PHASE_ERROR_EARLY_MAX_HI = 7'h25;
  localparam logic [ADDR_W-1:0] ADDR_RESYNC_COUNT_LO = 7'h26;
  localparam logic [ADDR_W-1:0] ADDR_RESYNC_COUNT_HI = 7'h27;
  localparam logic [ADDR_W-1:0] ADDR_HARD_SYNC_COUNT_LO = 7'h28;
  localparam logic [ADDR_W-1:0] ADDR_HARD_SYNC_COUNT_HI = 7'h29;
  localparam logic [ADDR_W-1:0] ADDR_LOOP_DELAY_LAST_LO = 7'h2A;
  localparam logic [ADDR_W-1:0] ADDR_LOOP_DELAY_LAST_HI = 7'h2B;
  localparam logic [ADDR_W-1:0] ADDR_LOOP_DELAY_MAX_LO = 7'h2C;
  localparam logic [ADDR_W-1:0] ADDR_LOOP_DELAY_MAX_HI = 7'h2D;
  localparam logic [ADDR_W-1:0] ADDR_LOCKED_WRITE_COUNT = 7'h2E;
  localparam logic [ADDR_W-1:0] ADDR_SPI_CRC_ERROR_COUNT = 7'h2F;

  // First and last address served from the read snapshot; the register file decodes the
  // addresses one by one, the testbenches use the range
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [ADDR_W-1:0] ADDR_SNAPSHOT_FIRST = ADDR_BIT_ERROR_COUNT_LO;
  localparam logic [ADDR_W-1:0] ADDR_SNAPSHOT_LAST = ADDR_SPI_CRC_ERROR_COUNT;
  /* verilator lint_on UNUSEDPARAM */

  // CONTROL fields: CLEAR_COUNTERS is an action (reads 0), LOCK is set by writing 1 and cleared
  // only by reset, SPI_CRC_EN takes effect from the next frame
  localparam int CONTROL_CLEAR_COUNTERS = 0;
  localparam int CONTROL_LOCK = 1;
  localparam int CONTROL_SPI_CRC_EN = 2;

  // STATUS fields
  localparam int STATUS_BUS_IDLE = 0;
  localparam int STATUS_HS_ENABLED = 1;
  localparam int STATUS_SHADOW_PENDING = 2;
  localparam int STATUS_SHADOW_VALID = 3;
  localparam int STATUS_BUS_DOM_TIMEOUT = 4;
  localparam int STATUS_TX_DOM_RELEASE = 5;
  localparam int STATUS_SEGMENT_LSB = 6;

  // STATUS2 fields
  localparam int STATUS2_FAIL_SILENT = 0;
  localparam int STATUS2_MODE_LSB = 1;
  localparam int STATUS2_SAM = 3;

  // FLAGS and IRQ_MASK fields
  localparam int FLAG_BIT_ERROR = 0;
  localparam int FLAG_BUS_DOM_TIMEOUT = 1;
  localparam int FLAG_TX_DOM_TIMEOUT = 2;
  localparam int FLAG_CONFIG_REFUSED = 3;
  localparam int FLAG_CONFIG_COMMITTED = 4;
  localparam int FLAG_SPI_DROPPED = 5;
  localparam int FLAG_RESYNC_LIMITED = 6;
  localparam int FLAG_COUNT = 7;

  // FLAGS2 and IRQ_MASK2 fields
  localparam int FLAG2_LOOP_DELAY_LATE = 0;
  localparam int FLAG2_LOCKED_WRITE = 1;
  localparam int FLAG2_CONFIG_FAULT = 2;
  localparam int FLAG2_SPI_CRC_ERROR = 3;
  localparam int FLAG2_COUNT = 4;

  // STATUS after reset: only SHADOW_VALID; the register file assembles STATUS from its
  // inputs, the testbenches check against this value
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [DATA_W-1:0] STATUS_RESET_VALUE = 8'h08;
  localparam logic [DATA_W-1:0] STATUS2_RESET_VALUE = 8'h00;
  /* verilator lint_on UNUSEDPARAM */

  // Segment state of the bit
  typedef enum logic [1:0] {
    SEG_SYNC   = 2'd0,
    SEG_PROP   = 2'd1,
    SEG_PHASE1 = 2'd2,
    SEG_PHASE2 = 2'd3
  } segment_e;

  // Synchronization action decided by resync in the edge clock
  typedef enum logic [2:0] {
    ACT_NONE     = 3'd0,
    ACT_RESTART  = 3'd1,
    ACT_NEW_BIT  = 3'd2,
    ACT_LENGTHEN = 3'd3,
    ACT_SHORTEN  = 3'd4
  } sync_action_e;

  // Operating mode, committed with the timing set
  typedef enum logic [1:0] {
    MODE_NORMAL            = 2'd0,
    MODE_LISTEN_ONLY       = 2'd1,
    MODE_LOOPBACK_INTERNAL = 2'd2,
    MODE_LOOPBACK_EXTERNAL = 2'd3
  } op_mode_e;

  // Legal register values of the mode and triple-sampling fields
  localparam int MODE_MAX = 3;
  localparam int SAM_MAX = 1;

  // The five timing fields, as programmed
  typedef struct packed {
    logic [FIELD_W-1:0] prescaler;
    logic [FIELD_W-1:0] prop_seg;
    logic [FIELD_W-1:0] phase_seg1;
    logic [FIELD_W-1:0] phase_seg2;
    logic [FIELD_W-1:0] sjw;
  } timing_t;

  // Mode and triple-sampling fields, as programmed (register values, checked at commit)
  typedef struct packed {
    logic [FIELD_W-1:0] mode;  // op_mode_e code, 0..MODE_MAX
    logic [FIELD_W-1:0] sam;   // 1 = triple sampling, 0..SAM_MAX
  } mode_cfg_t;

  // Values derived from a timing set, all in clocks; computed once, held in flops
  typedef struct packed {
    logic [FIELD_W-1:0] prescaler;       // clocks per quantum, P
    logic [POS_W-1:0]   ps1_start;       // (1 + PROP_SEG) x P
    logic [POS_W-1:0]   sp_pos;          // (1 + PROP_SEG + PHASE_SEG1) x P, the sample clock
    logic [POS_W-1:0]   bit_last;        // N - 1
    logic [POS_W-1:0]   sjw_clks;        // SJW x P
    logic [POS_W-1:0]   sam_first_pos;   // SP - 2P = (PROP_SEG + PHASE_SEG1 - 1) x P
    logic [POS_W-1:0]   sam_second_pos;  // SP - P = (PROP_SEG + PHASE_SEG1) x P
  } timing_derived_t;

  // Odd parity: one bit per active field and per derived value. Field bit order: prescaler,
  // prop_seg, phase_seg1, phase_seg2, sjw, mode, sam (bit 0 first). Derived bit order: prescaler,
  // ps1_start, sp_pos, bit_last, sjw_clks, sam_first_pos, sam_second_pos.
  localparam int FIELD_PARITY_W = 7;
  localparam int DERIVED_PARITY_W = 7;
  localparam int PARITY_PRESCALER = 0;
  localparam int PARITY_PROP_SEG = 1;
  localparam int PARITY_PHASE_SEG1 = 2;
  localparam int PARITY_PHASE_SEG2 = 3;
  localparam int PARITY_SJW = 4;
  localparam int PARITY_MODE = 5;
  localparam int PARITY_SAM = 6;
  localparam int PARITY_D_PRESCALER = 0;
  localparam int PARITY_D_PS1_START = 1;
  localparam int PARITY_D_SP_POS = 2;
  localparam int PARITY_D_BIT_LAST = 3;
  localparam int PARITY_D_SJW_CLKS = 4;
  localparam int PARITY_D_SAM_FIRST = 5;
  localparam int PARITY_D_SAM_SECOND = 6;

  // SPI frame CRC-8: polynomial x^8 + x^2 + x + 1, initial value 0xFF, MSB first, no final XOR.
  // Hamming distance 4 up to 119 data bits, so at every frame length of this port.
  localparam logic [7:0] SPI_CRC_POLY = 8'h07;
  localparam logic [7:0] SPI_CRC_INIT = 8'hFF;

  // Receive latency subtracted from a loop-delay count: S + P + 1 clocks (P added at run time)
  localparam int LOOP_DELAY_FIXED_CLKS = SYNC_STAGES + 1;

  function automatic logic timing_is_legal(input timing_t timing);
    logic fields_in_range;
    fields_in_range = (int'(timing.prescaler) >= PRESCALER_MIN)
                    && (int'(timing.prescaler) <= PRESCALER_MAX)
                    && (int'(timing.prop_seg) >= PROP_SEG_MIN)
                    && (int'(timing.prop_seg) <= PROP_SEG_MAX)
                    && (int'(timing.phase_seg1) >= PHASE_SEG1_MIN)
                    && (int'(timing.phase_seg1) <= PHASE_SEG1_MAX)
                    && (int'(timing.phase_seg2) >= PHASE_SEG2_MIN)
                    && (int'(timing.phase_seg2) <= PHASE_SEG2_MAX)
                    && (int'(timing.sjw) >= SJW_MIN)
                    && (int'(timing.sjw) <= SJW_MAX);
    return fields_in_range && (timing.sjw <= timing.phase_seg2);
  endfunction

  function automatic logic mode_cfg_is_legal(input mode_cfg_t mode_cfg);
    return (int'(mode_cfg.mode) <= MODE_MAX) && (int'(mode_cfg.sam) <= SAM_MAX);
  endfunction

  // Plausibility of an active set: the relations every accepted set satisfies, by compares,
  // additions, subtractions and constant shifts only. Every sum and difference is one bit wider
  // than the positions, so none wraps and a difference whose top bit is set was negative (N up to
  // 2^15 can read negative against a small SP: such a bit_last fails its bound anyway). It cannot
  // tell whether a position is the right multiple of the prescaler. P <= SP - 2P and
  // SJWP <= 16P follow from the other relations and are not computed.
  localparam int PLAUSIBLE_W = POS_W + 1;

  function automatic logic timing_plausible(input timing_t timing, input mode_cfg_t mode_cfg,
                                            input timing_derived_t derived);
    logic [PLAUSIBLE_W-1:0] quantum;
    logic [PLAUSIBLE_W-1:0] two_quanta;
    logic [PLAUSIBLE_W-1:0] sixteen_quanta;
    logic [PLAUSIBLE_W-1:0] thirty_three_quanta;
    logic [PLAUSIBLE_W-1:0] ps1_start;
    logic [PLAUSIBLE_W-1:0] sp_pos;
    logic [PLAUSIBLE_W-1:0] bit_end;
    logic [PLAUSIBLE_W-1:0] sjw_clks;
    logic [PLAUSIBLE_W-1:0] sam_first;
    logic [PLAUSIBLE_W-1:0] sam_second;
    logic [PLAUSIBLE_W-1:0] phase1_clks;
    logic [PLAUSIBLE_W-1:0] phase2_clks;
    logic [PLAUSIBLE_W-1:0] first_to_second;
    logic [PLAUSIBLE_W-1:0] second_to_sp;
    logic order_ok;
    quantum = PLAUSIBLE_W'(derived.prescaler);
    two_quanta = {quantum[PLAUSIBLE_W-2:0], 1'b0};
    // The largest legal fields as constant shifts of P: 16 quanta and 32 + 1 quanta
    sixteen_quanta = {quantum[PLAUSIBLE_W-5:0], 4'b0000};
    thirty_three_quanta = {quantum[PLAUSIBLE_W-6:0], 5'b00000} + quantum;
    ps1_start = PLAUSIBLE_W'(derived.ps1_start);
    sp_pos = PLAUSIBLE_W'(derived.sp_pos);
    // N = bit_last + 1
    bit_end = PLAUSIBLE_W'(derived.bit_last) + PLAUSIBLE_W'(1);
    sjw_clks = PLAUSIBLE_W'(derived.sjw_clks);
    sam_first = PLAUSIBLE_W'(derived.sam_first_pos);
    sam_second = PLAUSIBLE_W'(derived.sam_second_pos);
    // PHASE_SEG1 and PHASE_SEG2 in clocks, and the steps between the three samples; the order
    // rows need each difference non-negative, so the top bit stands for "negative"
    phase1_clks = sp_pos - ps1_start;
    phase2_clks = bit_end - sp_pos;
    first_to_second = sam_second - sam_first;
    second_to_sp = sp_pos - sam_second;
    order_ok = (derived.prescaler == timing.prescaler)
             && (two_quanta <= ps1_start)
             && !phase1_clks[PLAUSIBLE_W-1] && (quantum <= phase1_clks)
             && (first_to_second == quantum)
             && (second_to_sp == quantum)
             && !phase2_clks[PLAUSIBLE_W-1] && (two_quanta <= phase2_clks)
             && (derived.bit_last <= POS_LAST_MAX)
             && (quantum <= sjw_clks)
             && (sjw_clks <= phase2_clks)
             && (ps1_start <= thirty_three_quanta)
             && (phase1_clks <= sixteen_quanta)
             && (phase2_clks <= sixteen_quanta);
    return timing_is_legal(timing) && mode_cfg_is_legal(mode_cfg) && order_ok;
  endfunction

  function automatic logic field_parity(input logic [FIELD_W-1:0] value);
    return ~^value;
  endfunction

  function automatic logic pos_parity(input logic [POS_W-1:0] value);
    return ~^value;
  endfunction

  function automatic logic [FIELD_PARITY_W-1:0] fields_parity(input timing_t timing,
                                                              input mode_cfg_t mode_cfg);
    logic [FIELD_PARITY_W-1:0] parity;
    parity[PARITY_PRESCALER] = field_parity(timing.prescaler);
    parity[PARITY_PROP_SEG] = field_parity(timing.prop_seg);
    parity[PARITY_PHASE_SEG1] = field_parity(timing.phase_seg1);
    parity[PARITY_PHASE_SEG2] = field_parity(timing.phase_seg2);
    parity[PARITY_SJW] = field_parity(timing.sjw);
    parity[PARITY_MODE] = field_parity(mode_cfg.mode);
    parity[PARITY_SAM] = field_parity(mode_cfg.sam);
    return parity;
  endfunction

  function automatic logic [DERIVED_PARITY_W-1:0] derived_parity(input timing_derived_t derived);
    logic [DERIVED_PARITY_W-1:0] parity;
    parity[PARITY_D_PRESCALER] = field_parity(derived.prescaler);
    parity[PARITY_D_PS1_START] = pos_parity(derived.ps1_start);
    parity[PARITY_D_SP_POS] = pos_parity(derived.sp_pos);
    parity[PARITY_D_BIT_LAST] = pos_parity(derived.bit_last);
    parity[PARITY_D_SJW_CLKS] = pos_parity(derived.sjw_clks);
    parity[PARITY_D_SAM_FIRST] = pos_parity(derived.sam_first_pos);
    parity[PARITY_D_SAM_SECOND] = pos_parity(derived.sam_second_pos);
    return parity;
  endfunction

  // One CRC-8 step for one bit, MSB first
  function automatic logic [7:0] spi_crc_bit(input logic [7:0] crc, input logic data_bit);
    return {crc[6:0], 1'b0} ^ ((crc[7] ^ data_bit) ? SPI_CRC_POLY : 8'h00);
  endfunction

  // CRC-8 over one byte, MSB first: eight single-bit steps unrolled
  function automatic logic [7:0] spi_crc_byte(input logic [7:0] crc, input logic [7:0] data);
    logic [7:0] value;
    value = crc;
    for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
      value = spi_crc_bit(value, data[bit_idx]);
    end
    return value;
  endfunction

  // Elaboration-time range check of integer parameters, before they are cut to field width
  function automatic logic timing_params_legal(input int prescaler, input int prop_seg,
                                               input int phase_seg1, input int phase_seg2,
                                               input int sjw);
    return (prescaler >= PRESCALER_MIN) && (prescaler <= PRESCALER_MAX)
        && (prop_seg >= PROP_SEG_MIN) && (prop_seg <= PROP_SEG_MAX)
        && (phase_seg1 >= PHASE_SEG1_MIN) && (phase_seg1 <= PHASE_SEG1_MAX)
        && (phase_seg2 >= PHASE_SEG2_MIN) && (phase_seg2 <= PHASE_SEG2_MAX)
        && (sjw >= SJW_MIN) && (sjw <= SJW_MAX) && (sjw <= phase_seg2);
  endfunction

  // Elaboration-time only: builds a timing set from integer parameters. The upper bits of the
  // integers are dropped on purpose; timing_params_legal checks the full values.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic timing_t timing_from_ints(input int prescaler, input int prop_seg,
                                               input int phase_seg1, input int phase_seg2,
                                               input int sjw);
    timing_t timing;
    timing.prescaler = FIELD_W'(prescaler);
    timing.prop_seg = FIELD_W'(prop_seg);
    timing.phase_seg1 = FIELD_W'(phase_seg1);
    timing.phase_seg2 = FIELD_W'(phase_seg2);
    timing.sjw = FIELD_W'(sjw);
    return timing;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset values of the mode fields: NORMAL, triple sampling off
  localparam mode_cfg_t MODE_CFG_RESET = '{mode: FIELD_W'(MODE_NORMAL), sam: '0};

  // Elaboration-time only (reset values from parameters): the products here are constants.
  // At run time cfg computes the same values with a sequential shift-and-add multiplier.
  function automatic timing_derived_t timing_derive_const(input int prescaler, input int prop_seg,
                                                          input int phase_seg1,
                                                          input int phase_seg2, input int sjw);
    timing_derived_t derived;
    derived.prescaler = FIELD_W'(prescaler);
    derived.ps1_start = POS_W'((1 + prop_seg) * prescaler);
    derived.sp_pos = POS_W'((1 + prop_seg + phase_seg1) * prescaler);
    derived.bit_last = POS_W'((1 + prop_seg + phase_seg1 + phase_seg2) * prescaler - 1);
    derived.sjw_clks = POS_W'(sjw * prescaler);
    derived.sam_first_pos = POS_W'((prop_seg + phase_seg1 - 1) * prescaler);
    derived.sam_second_pos = POS_W'((prop_seg + phase_seg1) * prescaler);
    return derived;
  endfunction

endpackage
