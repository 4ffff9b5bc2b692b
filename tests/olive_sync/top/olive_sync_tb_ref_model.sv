// Reference model and scoreboard of olive_sync_top, written from the specification: cycle-based on
// the DUT clock, it takes the DUT input pins only, predicts every output pin and the register file
// each clock (commit clock included), compares the pins every clock and checks every SPI read byte
// at the MISO pin, CRC-protected frames included.
`timescale 1ns / 1ps
module olive_sync_tb_ref_model
  import olive_sync_pkg::*;
#(
    parameter int PRESCALER = DEFAULT_PRESCALER,
    parameter int PROP_SEG = DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = DEFAULT_PHASE_SEG2,
    parameter int SJW = DEFAULT_SJW,
    parameter int DOM_TIMEOUT_CLKS = DEFAULT_DOM_TIMEOUT_CLKS,
    parameter int SPI_MAX_BYTES = DEFAULT_SPI_MAX_BYTES,
    // Derived values of a shadow write in clock w are ready from clock w + 11
    parameter int DERIVE_READY_CLKS = 11,
    // A read byte is fetched in the clock its previous bit is sampled, or up to two clocks later
    parameter int FETCH_WINDOW_CLKS = 3,
    parameter int MAX_PRINTED_ERRORS = 40
) (
    input logic i_clk,
    input logic i_rst_n,
    // DUT inputs
    input logic i_can_rx,
    input logic i_spi_sclk,
    input logic i_spi_cs_n,
    input logic i_spi_mosi,
    input logic i_tx_bit,
    input logic i_tx_enable,
    // DUT outputs under check
    input logic i_dut_can_tx,
    input logic i_dut_spi_miso,
    input logic i_dut_spi_miso_oe,
    input logic i_dut_tx_point,
    input logic i_dut_sample_point,
    input logic i_dut_sampled_bit,
    input logic i_dut_bit_error,
    input logic i_dut_hard_sync,
    input logic i_dut_resync,
    input logic i_dut_bus_idle,
    input logic i_dut_hs_enabled,
    input logic i_dut_irq,
    input logic [1:0] i_dut_mode
);

  localparam int BUS_IDLE_SAT = BUS_IDLE_BITS;
  localparam int BYTE_BITS = 8;
  localparam int MAX_FRAME_BYTES = 17;
  localparam int SNAPSHOT_BYTES = int'(ADDR_SNAPSHOT_LAST) - int'(ADDR_SNAPSHOT_FIRST) + 1;
  localparam int COUNT16_MAX = 16'hFFFF;
  localparam int COUNT8_MAX = 8'hFF;
  localparam logic [ADDR_W-1:0] ADDR_MASK = 7'h7F;
  localparam int AGE_MAX = 1 << 20;
  localparam int WR_BYTES = SPI_MAX_BYTES_LIMIT;
  localparam int MODES = 4;
  // CRC-8 of the SPI frames as the specification gives it: x^8 + x^2 + x + 1, initial value 0xFF,
  // MSB first, no reflection, no final XOR
  localparam logic [BYTE_BITS-1:0] CRC8_POLY = 8'h07;
  localparam logic [BYTE_BITS-1:0] CRC8_INIT = 8'hFF;

  // ---------------------------------------------------------------------------------------------
  // Model state: the value of each flop during the current clock
  // ---------------------------------------------------------------------------------------------
  // Synchronizers, and whether their second stage holds a sampled pin rather than its reset level
  logic rx_meta_r, rx_sync_r;
  logic sclk_meta_r, sclk_sync_r;
  logic cs_meta_r, cs_sync_r;
  logic mosi_meta_r, mosi_sync_r;
  logic sync_real1_r, sync_real2_r;
  // Receive filter
  logic rx_level_r;
  int rx_count_r;
  logic rx_fall_r;
  // Segment machine, with the triple-sampling marks
  int position_r;
  segment_e segment_r;
  logic tx_point_r;
  logic sample_point_r;
  logic sampled_bit_r;
  logic sam_first_taken_r, sam_second_taken_r;
  logic sam_first_value_r, sam_second_value_r;
  // Resync
  logic synced_r;
  logic hard_sync_r;
  logic resync_r;
  logic limited_r;
  logic phase_valid_r;
  int phase_error_r;
  // Bus monitor
  int recessive_count_r;
  logic hs_enable_r;
  logic bus_idle_r;
  int bus_dom_run_r;
  logic bus_timeout_r;
  logic bus_timeout_set_r;
  // Transmit control: the transmit level and the pin flop, the loop-delay measurement
  logic tx_level_r;
  logic can_tx_r;
  logic tx_enable_r;
  int tx_dom_run_r;
  logic tx_released_r;
  logic tx_timeout_set_r;
  logic bit_error_r;
  logic loop_armed_r;
  int loop_count_r;
  logic loop_valid_r;
  int loop_delay_r;
  logic loop_late_r;
  // Configuration
  timing_t active_r;
  mode_cfg_t active_mode_r;
  timing_t shadow_r;
  mode_cfg_t shadow_mode_r;
  logic [FIELD_PARITY_W-1:0] shadow_parity_r;
  int prescaler_r, ps1_start_r, sp_pos_r, bit_last_r, sjw_clks_r, sam_first_r, sam_second_r;
  logic pending_r;
  int derive_age_r;
  logic commit_r;
  logic refused_r;
  // Register file
  logic [FLAG_COUNT-1:0] flags_r;
  logic [FLAG_COUNT-1:0] irq_mask_r;
  logic [FLAG2_COUNT-1:0] flags2_r;
  logic [FLAG2_COUNT-1:0] irq_mask2_r;
  logic lock_r;
  logic crc_en_r;
  int bit_error_count_r;
  int limited_count_r;
  int drop_count_r;
  int refused_count_r;
  logic [PHASE_W-1:0] phase_last_r;
  logic [PHASE_W-1:0] phase_max_r;
  logic [PHASE_W-1:0] phase_late_max_r;
  logic [PHASE_W-1:0] phase_early_max_r;
  int resync_count_r;
  int hard_sync_count_r;
  logic [LOOP_DELAY_W-1:0] loop_last_r;
  logic [LOOP_DELAY_W-1:0] loop_max_r;
  int locked_count_r;
  int crc_error_count_r;
  logic irq_r;
  // SPI slave
  logic sclk_prev_r;
  logic cs_prev_r;
  logic armed_r;
  logic in_frame_r;
  logic frame_crc_r;
  logic [BYTE_BITS-1:0] crc_r;
  int frame_bits_r;
  logic [BYTE_BITS-1:0] shift_r;
  logic [BYTE_BITS-1:0] command_r;
  logic [BYTE_BITS-1:0] staged_r[MAX_FRAME_BYTES];
  logic wr_apply_r;
  logic [ADDR_W-1:0] wr_addr_r;
  int wr_count_r;
  logic [BYTE_BITS-1:0] wr_data_r[WR_BYTES];
  logic drop_r;
  logic crc_error_r;
  // Read prediction: candidate values of each fetched byte and of the counter snapshot
  logic [BYTE_BITS-1:0] fetch_value_r[MAX_FRAME_BYTES][FETCH_WINDOW_CLKS];
  logic [ADDR_W-1:0] fetch_addr_r[MAX_FRAME_BYTES];
  int fetch_left_r[MAX_FRAME_BYTES];
  logic [BYTE_BITS-1:0] snapshot_r[FETCH_WINDOW_CLKS][SNAPSHOT_BYTES];
  int snapshot_left_r;

  // MISO as the master sees it, captured at the pins
  logic [BYTE_BITS-1:0] pin_bytes[MAX_FRAME_BYTES];
  int pin_bits;

  // Bookkeeping
  logic seen_reset;
  logic in_reset_prev;
  longint unsigned clock_count;
  int unsigned pin_checks;
  int unsigned read_checks;
  int unsigned errors;
  int unsigned printed_errors;
  int unsigned clear_with_event;
  int unsigned w1c_with_event;
  int unsigned model_commits;
  int unsigned model_refusals;
  int unsigned model_drops;
  int unsigned model_limited;
  int unsigned model_hard_syncs;
  int unsigned model_resyncs;
  int unsigned model_bit_errors;
  int unsigned model_bus_timeouts;
  int unsigned model_tx_timeouts;
  int unsigned model_writes;
  int unsigned model_reads;
  int unsigned model_resets;
  // New features
  int unsigned mode_commits[MODES];
  longint unsigned mode_clocks[MODES];
  int unsigned model_sam_clocks;
  int unsigned model_sam_overrides;
  int unsigned model_loop_records;
  int unsigned model_loop_late;
  int unsigned model_locked_writes;
  int unsigned model_lock_sets;
  int unsigned model_crc_frames;
  int unsigned model_crc_errors;
  int unsigned model_crc_reads;
  int unsigned model_crc_writes;
  int unsigned model_crc_drops;
  int unsigned model_clears;
  int unsigned model_mode_refusals;
  int unsigned ready_blocked_clocks;
  int unsigned largest_committed_prescaler;
  int unsigned long_quantum_commits;
  int unsigned ready_edge_commits;
  int unsigned busy_blocked_clocks;
  int unsigned snapshot_reads;
  int unsigned new_register_reads;
  int unsigned model_hs_rises;
  int unsigned model_idle_rises;
  string scenario;

  initial begin
    seen_reset = 1'b0;
    in_reset_prev = 1'b0;
    clock_count = 0;
    pin_checks = 0;
    read_checks = 0;
    errors = 0;
    printed_errors = 0;
    clear_with_event = 0;
    w1c_with_event = 0;
    model_commits = 0;
    model_refusals = 0;
    model_drops = 0;
    model_limited = 0;
    model_hard_syncs = 0;
    model_resyncs = 0;
    model_bit_errors = 0;
    model_bus_timeouts = 0;
    model_tx_timeouts = 0;
    model_writes = 0;
    model_reads = 0;
    model_resets = 0;
    for (int mode = 0; mode < MODES; mode++) begin
      mode_commits[mode] = 0;
      mode_clocks[mode]  = 0;
    end
    model_sam_clocks = 0;
    model_sam_overrides = 0;
    model_loop_records = 0;
    model_loop_late = 0;
    model_locked_writes = 0;
    model_lock_sets = 0;
    model_crc_frames = 0;
    model_crc_errors = 0;
    model_crc_reads = 0;
    model_crc_writes = 0;
    model_crc_drops = 0;
    model_clears = 0;
    model_mode_refusals = 0;
    ready_blocked_clocks = 0;
    largest_committed_prescaler = 0;
    long_quantum_commits = 0;
    ready_edge_commits = 0;
    busy_blocked_clocks = 0;
    snapshot_reads = 0;
    new_register_reads = 0;
    model_hs_rises = 0;
    model_idle_rises = 0;
    pin_bits = 0;
    scenario = "start";
  end

  task automatic set_scenario(input string name);
    scenario = name;
  endtask

  task automatic report_error(input string what);
    errors++;
    if (printed_errors < MAX_PRINTED_ERRORS) begin
      printed_errors++;
      $display("ERROR t=%0t ns scenario=%s model: %s", $realtime, scenario, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function automatic int table_segment(input int position);
    if (position < prescaler_r) return int'(SEG_SYNC);
    if (position < ps1_start_r) return int'(SEG_PROP);
    return int'(SEG_PHASE1);
  endfunction

  function automatic op_mode_e active_mode();
    return op_mode_e'(active_mode_r.mode[1:0]);
  endfunction

  // The shadow set would be accepted: fields in range and parity as stored at the write
  function automatic logic shadow_valid();
    return timing_is_legal(shadow_r) && mode_cfg_is_legal(shadow_mode_r) &&
        (fields_parity(shadow_r, shadow_mode_r) == shadow_parity_r);
  endfunction

  function automatic logic [BYTE_BITS-1:0] status_value();
    logic [BYTE_BITS-1:0] status;
    status = '0;
    status[STATUS_BUS_IDLE] = bus_idle_r;
    status[STATUS_HS_ENABLED] = hs_enable_r;
    status[STATUS_SHADOW_PENDING] = pending_r;
    status[STATUS_SHADOW_VALID] = shadow_valid();
    status[STATUS_BUS_DOM_TIMEOUT] = bus_timeout_r;
    status[STATUS_TX_DOM_RELEASE] = tx_released_r;
    status[STATUS_SEGMENT_LSB+:2] = segment_r;
    return status;
  endfunction

  // Every accepted set passes parity and plausibility, and nothing is injected here: FAIL_SILENT
  // reads 0 and the timing never falls back to the default set
  function automatic logic [BYTE_BITS-1:0] status2_value();
    logic [BYTE_BITS-1:0] status;
    status = '0;
    status[STATUS2_FAIL_SILENT] = 1'b0;
    status[STATUS2_MODE_LSB+:2] = active_mode_r.mode[1:0];
    status[STATUS2_SAM] = active_mode_r.sam[0];
    return status;
  endfunction

  // Value of a counter or statistics byte, 0x18..0x2F, as live state
  function automatic logic [BYTE_BITS-1:0] counter_value(input logic [ADDR_W-1:0] addr);
    logic [15:0] bit_errors, limited, resyncs, hard_syncs;
    bit_errors = 16'(bit_error_count_r);
    limited = 16'(limited_count_r);
    resyncs = 16'(resync_count_r);
    hard_syncs = 16'(hard_sync_count_r);
    case (addr)
      ADDR_BIT_ERROR_COUNT_LO: return bit_errors[7:0];
      ADDR_BIT_ERROR_COUNT_HI: return bit_errors[15:8];
      ADDR_RESYNC_LIMITED_COUNT_LO: return limited[7:0];
      ADDR_RESYNC_LIMITED_COUNT_HI: return limited[15:8];
      ADDR_SPI_DROP_COUNT: return 8'(drop_count_r);
      ADDR_CONFIG_REFUSED_COUNT: return 8'(refused_count_r);
      ADDR_PHASE_ERROR_LAST_LO: return phase_last_r[7:0];
      ADDR_PHASE_ERROR_LAST_HI: return phase_last_r[15:8];
      ADDR_PHASE_ERROR_MAX_LO: return phase_max_r[7:0];
      ADDR_PHASE_ERROR_MAX_HI: return phase_max_r[15:8];
      ADDR_PHASE_ERROR_LATE_MAX_LO: return phase_late_max_r[7:0];
      ADDR_PHASE_ERROR_LATE_MAX_HI: return phase_late_max_r[15:8];
      ADDR_PHASE_ERROR_EARLY_MAX_LO: return phase_early_max_r[7:0];
      ADDR_PHASE_ERROR_EARLY_MAX_HI: return phase_early_max_r[15:8];
      ADDR_RESYNC_COUNT_LO: return resyncs[7:0];
      ADDR_RESYNC_COUNT_HI: return resyncs[15:8];
      ADDR_HARD_SYNC_COUNT_LO: return hard_syncs[7:0];
      ADDR_HARD_SYNC_COUNT_HI: return hard_syncs[15:8];
      ADDR_LOOP_DELAY_LAST_LO: return loop_last_r[7:0];
      ADDR_LOOP_DELAY_LAST_HI: return loop_last_r[15:8];
      ADDR_LOOP_DELAY_MAX_LO: return loop_max_r[7:0];
      ADDR_LOOP_DELAY_MAX_HI: return loop_max_r[15:8];
      ADDR_LOCKED_WRITE_COUNT: return 8'(locked_count_r);
      ADDR_SPI_CRC_ERROR_COUNT: return 8'(crc_error_count_r);
      default: return 8'h00;
    endcase
  endfunction

  function automatic logic [BYTE_BITS-1:0] control_value();
    logic [BYTE_BITS-1:0] control;
    control = '0;
    control[CONTROL_LOCK] = lock_r;
    control[CONTROL_SPI_CRC_EN] = crc_en_r;
    return control;
  endfunction

  // Live register value of any address in the current clock
  function automatic logic [BYTE_BITS-1:0] reg_value(input logic [ADDR_W-1:0] addr);
    case (addr)
      ADDR_ID: return ID_VALUE;
      ADDR_VERSION: return VERSION_VALUE;
      ADDR_CONTROL: return control_value();
      ADDR_STATUS: return status_value();
      ADDR_FLAGS: return {1'b0, flags_r};
      ADDR_IRQ_MASK: return {1'b0, irq_mask_r};
      ADDR_FLAGS2: return {4'b0, flags2_r};
      ADDR_IRQ_MASK2: return {4'b0, irq_mask2_r};
      ADDR_SHADOW_PRESCALER: return shadow_r.prescaler;
      ADDR_SHADOW_PROP_SEG: return shadow_r.prop_seg;
      ADDR_SHADOW_PHASE_SEG1: return shadow_r.phase_seg1;
      ADDR_SHADOW_PHASE_SEG2: return shadow_r.phase_seg2;
      ADDR_SHADOW_SJW: return shadow_r.sjw;
      ADDR_SHADOW_MODE: return shadow_mode_r.mode;
      ADDR_SHADOW_SAM: return shadow_mode_r.sam;
      ADDR_STATUS2: return status2_value();
      ADDR_ACTIVE_PRESCALER: return active_r.prescaler;
      ADDR_ACTIVE_PROP_SEG: return active_r.prop_seg;
      ADDR_ACTIVE_PHASE_SEG1: return active_r.phase_seg1;
      ADDR_ACTIVE_PHASE_SEG2: return active_r.phase_seg2;
      ADDR_ACTIVE_SJW: return active_r.sjw;
      ADDR_ACTIVE_MODE: return active_mode_r.mode;
      ADDR_ACTIVE_SAM: return active_mode_r.sam;
      default: begin
        if ((addr >= ADDR_SNAPSHOT_FIRST) && (addr <= ADDR_SNAPSHOT_LAST))
          return counter_value(addr);
        return 8'h00;
      end
    endcase
  endfunction

  function automatic logic in_snapshot(input logic [ADDR_W-1:0] addr);
    return (addr >= ADDR_SNAPSHOT_FIRST) && (addr <= ADDR_SNAPSHOT_LAST);
  endfunction

  // Registers added with the operating modes, statistics and integrity features
  function automatic logic is_new_register(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_FLAGS2) || (addr == ADDR_IRQ_MASK2) || (addr == ADDR_SHADOW_MODE) ||
        (addr == ADDR_SHADOW_SAM) || (addr == ADDR_STATUS2) || (addr == ADDR_ACTIVE_MODE) ||
        (addr == ADDR_ACTIVE_SAM) || (addr == ADDR_CONTROL) ||
        ((addr >= ADDR_PHASE_ERROR_LATE_MAX_LO) && (addr <= ADDR_SNAPSHOT_LAST));
  endfunction

  // The locked registers: IRQ_MASK, IRQ_MASK2 and the shadow 0x08..0x0E
  function automatic logic is_locked_register(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_IRQ_MASK) || (addr == ADDR_IRQ_MASK2) ||
        ((addr >= ADDR_SHADOW_PRESCALER) && (addr <= ADDR_SHADOW_SAM));
  endfunction

  function automatic logic [BYTE_BITS-1:0] crc8_bit(input logic [BYTE_BITS-1:0] crc,
                                                    input logic data_bit);
    logic feedback;
    feedback = crc[BYTE_BITS-1] ^ data_bit;
    return {crc[BYTE_BITS-2:0], 1'b0} ^ (feedback ? CRC8_POLY : 8'h00);
  endfunction

  function automatic logic [BYTE_BITS-1:0] crc8_byte(input logic [BYTE_BITS-1:0] crc,
                                                     input logic [BYTE_BITS-1:0] value);
    logic [BYTE_BITS-1:0] result;
    result = crc;
    for (int bit_index = BYTE_BITS - 1; bit_index >= 0; bit_index--) begin
      result = crc8_bit(result, value[bit_index]);
    end
    return result;
  endfunction

  function automatic int saturate_inc(input int value, input int limit);
    return (value >= limit) ? limit : value + 1;
  endfunction

  task automatic load_derived(input timing_t timing);
    prescaler_r = int'(timing.prescaler);
    ps1_start_r = (1 + int'(timing.prop_seg)) * prescaler_r;
    sp_pos_r = (1 + int'(timing.prop_seg) + int'(timing.phase_seg1)) * prescaler_r;
    bit_last_r = (1 + int'(timing.prop_seg) + int'(timing.phase_seg1) + int'(timing.phase_seg2))
        * prescaler_r - 1;
    sjw_clks_r = int'(timing.sjw) * prescaler_r;
    sam_first_r = sp_pos_r - 2 * prescaler_r;
    sam_second_r = sp_pos_r - prescaler_r;
  endtask

  // Commit of the shadow set, at the end of the bit_end clock that allowed it
  task automatic apply_commit();
    if (shadow_valid()) begin
      active_r = shadow_r;
      active_mode_r = shadow_mode_r;
      load_derived(shadow_r);
      commit_r = 1'b1;
      model_commits++;
      mode_commits[shadow_mode_r.mode[1:0]]++;
      if (int'(shadow_r.prescaler) > largest_committed_prescaler) begin
        largest_committed_prescaler = int'(shadow_r.prescaler);
      end
      if (int'(shadow_r.prescaler) > 64) long_quantum_commits++;
    end else begin
      refused_r = 1'b1;
      model_refusals++;
      if (!mode_cfg_is_legal(shadow_mode_r)) model_mode_refusals++;
    end
    pending_r = 1'b0;
  endtask

  task automatic reset_state();
    rx_meta_r = RECESSIVE;
    rx_sync_r = RECESSIVE;
    sclk_meta_r = 1'b0;
    sclk_sync_r = 1'b0;
    cs_meta_r = 1'b1;
    cs_sync_r = 1'b1;
    mosi_meta_r = 1'b0;
    mosi_sync_r = 1'b0;
    sync_real1_r = 1'b0;
    sync_real2_r = 1'b0;
    rx_level_r = RECESSIVE;
    rx_count_r = 0;
    rx_fall_r = 1'b0;
    position_r = 0;
    segment_r = SEG_SYNC;
    tx_point_r = 1'b0;
    sample_point_r = 1'b0;
    sampled_bit_r = RECESSIVE;
    sam_first_taken_r = 1'b0;
    sam_second_taken_r = 1'b0;
    sam_first_value_r = RECESSIVE;
    sam_second_value_r = RECESSIVE;
    synced_r = 1'b0;
    hard_sync_r = 1'b0;
    resync_r = 1'b0;
    limited_r = 1'b0;
    phase_valid_r = 1'b0;
    phase_error_r = 0;
    recessive_count_r = 0;
    hs_enable_r = 1'b0;
    bus_idle_r = 1'b0;
    bus_dom_run_r = 0;
    bus_timeout_r = 1'b0;
    bus_timeout_set_r = 1'b0;
    tx_level_r = RECESSIVE;
    can_tx_r = RECESSIVE;
    tx_enable_r = 1'b0;
    tx_dom_run_r = 0;
    tx_released_r = 1'b0;
    tx_timeout_set_r = 1'b0;
    bit_error_r = 1'b0;
    loop_armed_r = 1'b0;
    loop_count_r = 0;
    loop_valid_r = 1'b0;
    loop_delay_r = 0;
    loop_late_r = 1'b0;
    active_r = timing_from_ints(PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW);
    active_mode_r = MODE_CFG_RESET;
    shadow_r = active_r;
    shadow_mode_r = MODE_CFG_RESET;
    shadow_parity_r = fields_parity(shadow_r, shadow_mode_r);
    load_derived(active_r);
    pending_r = 1'b0;
    derive_age_r = AGE_MAX;
    commit_r = 1'b0;
    refused_r = 1'b0;
    flags_r = '0;
    irq_mask_r = '0;
    flags2_r = '0;
    irq_mask2_r = '0;
    lock_r = 1'b0;
    crc_en_r = 1'b0;
    bit_error_count_r = 0;
    limited_count_r = 0;
    drop_count_r = 0;
    refused_count_r = 0;
    phase_last_r = '0;
    phase_max_r = '0;
    phase_late_max_r = '0;
    phase_early_max_r = '0;
    resync_count_r = 0;
    hard_sync_count_r = 0;
    loop_last_r = '0;
    loop_max_r = '0;
    locked_count_r = 0;
    crc_error_count_r = 0;
    irq_r = 1'b0;
    sclk_prev_r = 1'b0;
    cs_prev_r = 1'b1;
    armed_r = 1'b0;
    in_frame_r = 1'b0;
    frame_crc_r = 1'b0;
    crc_r = CRC8_INIT;
    frame_bits_r = 0;
    shift_r = '0;
    command_r = '0;
    wr_apply_r = 1'b0;
    wr_addr_r = '0;
    wr_count_r = 0;
    drop_r = 1'b0;
    crc_error_r = 1'b0;
    snapshot_left_r = 0;
    for (int index = 0; index < MAX_FRAME_BYTES; index++) begin
      fetch_left_r[index] = 0;
      staged_r[index] = '0;
    end
  endtask

  // Compares the bytes the master received with the predicted candidates of one read frame; with
  // CRC the byte after the data is the CRC over the command and the data bytes as sent
  task automatic check_read_frame(input int data_bytes, input logic with_crc);
    logic snapshot_used;
    logic image_ok;
    logic any_image_ok;
    logic [BYTE_BITS-1:0] got;
    logic [ADDR_W-1:0] addr;
    int frame_bytes;
    frame_bytes = data_bytes + 1 + (with_crc ? 1 : 0);
    if (pin_bits != frame_bytes * BYTE_BITS) begin
      report_error($sformatf(
                   "read frame: %0d SCLK rises at the pin, %0d synchronized",
                   pin_bits,
                   frame_bytes * BYTE_BITS
                   ));
      return;
    end
    read_checks++;
    if (pin_bytes[0] != 8'h00) begin
      report_error($sformatf(
                   "read frame: MISO during the command byte expected 0x00 got 0x%02h", pin_bytes[0]
                   ));
    end
    snapshot_used = 1'b0;
    for (int index = 1; index <= data_bytes; index++) begin
      addr = fetch_addr_r[index];
      got  = pin_bytes[index];
      read_checks++;
      if (is_new_register(addr)) new_register_reads++;
      if (in_snapshot(addr)) begin
        snapshot_used = 1'b1;
      end else begin
        logic match;
        match = 1'b0;
        for (int slot = 0; slot < FETCH_WINDOW_CLKS; slot++) begin
          if (fetch_value_r[index][slot] == got) match = 1'b1;
        end
        if (!match) begin
          report_error($sformatf(
                       "read 0x%02h expected 0x%02h (or 0x%02h, 0x%02h) got 0x%02h",
                       addr,
                       fetch_value_r[index][0],
                       fetch_value_r[index][1],
                       fetch_value_r[index][2],
                       got
                       ));
        end
      end
    end
    if (snapshot_used) begin
      snapshot_reads++;
      any_image_ok = 1'b0;
      for (int slot = 0; slot < FETCH_WINDOW_CLKS; slot++) begin
        image_ok = 1'b1;
        for (int index = 1; index <= data_bytes; index++) begin
          addr = fetch_addr_r[index];
          if (in_snapshot(addr)) begin
            if (snapshot_r[slot][addr-ADDR_SNAPSHOT_FIRST] != pin_bytes[index]) image_ok = 1'b0;
          end
        end
        if (image_ok) any_image_ok = 1'b1;
      end
      if (!any_image_ok) begin
        for (int index = 1; index <= data_bytes; index++) begin
          addr = fetch_addr_r[index];
          if (in_snapshot(addr)) begin
            report_error($sformatf(
                         "snapshot read 0x%02h expected 0x%02h got 0x%02h",
                         addr,
                         snapshot_r[0][addr-ADDR_SNAPSHOT_FIRST],
                         pin_bytes[index]
                         ));
          end
        end
      end
    end
    if (with_crc) begin
      logic [7:0] expected_crc;
      expected_crc = crc8_byte(CRC8_INIT, command_r);
      for (int index = 1; index <= data_bytes; index++) begin
        expected_crc = crc8_byte(expected_crc, pin_bytes[index]);
      end
      read_checks++;
      model_crc_reads++;
      if (pin_bytes[data_bytes+1] != expected_crc) begin
        report_error($sformatf(
                     "CRC read of 0x%02h, LEN %0d: CRC byte expected 0x%02h got 0x%02h",
                     command_r[ADDR_W-1:0],
                     data_bytes,
                     expected_crc,
                     pin_bytes[data_bytes+1]
                     ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // The clock: every flop of the block, from the state of the clock that ends here
  // ---------------------------------------------------------------------------------------------
  always @(posedge i_clk) begin : p_model
    logic rx_sync, sclk_sync, cs_sync, mosi_sync, filter_in;
    sync_action_e action;
    op_mode_e mode;
    logic eligible, late_edge, sample_now, bit_end, tx_point_now, sample_value;
    int edge_pos, bit_len, edge_error, shortened;
    int position_nxt;
    segment_e segment_nxt;
    logic sclk_rise, cs_fall, cs_rise;
    logic frame_ok, applied_write, frame_crc_error;
    int frame_bytes, data_count, read_len;
    logic busy;
    logic commit_base, ready;
    logic [BYTE_BITS-1:0] received;
    int byte_index;
    logic clear_counters, lock_set, crc_en_nxt, locked_hit, locked_event;
    logic [FLAG_COUNT-1:0] w1c_mask, events;
    logic [FLAG2_COUNT-1:0] w1c2_mask, events2;
    logic shadow_written;
    timing_t shadow_nxt;
    mode_cfg_t shadow_mode_nxt;
    logic [FIELD_PARITY_W-1:0] shadow_parity_nxt;
    logic [FLAG_COUNT-1:0] irq_mask_nxt;
    logic [FLAG2_COUNT-1:0] irq_mask2_nxt;
    logic [ADDR_W-1:0] addr;
    // next values of flops written late in the clock
    logic rx_level_nxt, rx_fall_nxt;
    int rx_count_nxt;
    logic tx_level_nxt, can_tx_nxt, tx_enable_nxt, tx_released_nxt, tx_timeout_set_nxt;
    logic bit_error_nxt;
    int   tx_dom_run_nxt;
    logic loop_armed_nxt, loop_valid_nxt, loop_late_nxt;
    int loop_count_nxt, loop_delay_nxt;
    logic sam_first_taken_nxt, sam_second_taken_nxt, sam_first_value_nxt, sam_second_value_nxt;
    int recessive_count_nxt;
    logic hs_enable_nxt, bus_idle_nxt;
    int bus_dom_run_nxt;
    logic bus_timeout_nxt, bus_timeout_set_nxt;
    logic do_commit;
    logic wr_apply_nxt, drop_nxt, crc_error_nxt, in_frame_nxt, armed_nxt, frame_crc_nxt;
    int frame_bits_nxt;
    logic [BYTE_BITS-1:0] shift_nxt, command_nxt, crc_nxt;
    logic [ FLAG_COUNT-1:0] flags_nxt;
    logic [FLAG2_COUNT-1:0] flags2_nxt;
    int bit_error_count_nxt, limited_count_nxt, drop_count_nxt, refused_count_nxt;
    int resync_count_nxt, hard_sync_count_nxt, locked_count_nxt, crc_error_count_nxt;
    logic [PHASE_W-1:0] phase_last_nxt, phase_max_nxt, phase_late_max_nxt, phase_early_max_nxt;
    logic [LOOP_DELAY_W-1:0] loop_last_nxt, loop_max_nxt;
    int magnitude;

    clock_count++;
    if (!i_rst_n && !in_reset_prev) model_resets++;
    in_reset_prev = !i_rst_n;
    if (!i_rst_n) begin
      reset_state();
      seen_reset = 1'b1;
    end else begin
      rx_sync = rx_sync_r;
      sclk_sync = sclk_sync_r;
      cs_sync = cs_sync_r;
      mosi_sync = mosi_sync_r;
      mode = active_mode();
      mode_clocks[mode]++;

      // ---- resync: action of this clock; the transmitter rule looks at the transmit level ----
      eligible = rx_fall_r && (sampled_bit_r == RECESSIVE) && !synced_r;
      late_edge = (segment_r != SEG_PHASE2);
      edge_pos = position_r;
      bit_len = bit_last_r + 1;
      edge_error = late_edge ? edge_pos : edge_pos - bit_len;
      action = ACT_NONE;
      if (eligible) begin
        if (hs_enable_r) begin
          action = late_edge ? ACT_RESTART : ACT_NEW_BIT;
        end else if (late_edge) begin
          if ((edge_pos == 0) || (tx_level_r == DOMINANT)) action = ACT_NONE;
          else if (edge_error <= sjw_clks_r) action = ACT_RESTART;
          else action = ACT_LENGTHEN;
        end else begin
          if (-edge_error <= sjw_clks_r) action = ACT_NEW_BIT;
          else action = ACT_SHORTEN;
        end
      end
      sample_now = (position_r == sp_pos_r) && (action == ACT_NONE);
      bit_end = (position_r == bit_last_r) && (action == ACT_NONE);
      tx_point_now = (position_r == 0) || (action == ACT_NEW_BIT);

      // ---- triple sampling: two earlier samples, discarded by any synchronization ----
      sample_value = rx_level_r;
      if (sample_now && active_mode_r.sam[0] && sam_first_taken_r && sam_second_taken_r) begin
        sample_value = (sam_first_value_r & sam_second_value_r) |
            (sam_first_value_r & rx_level_r) | (sam_second_value_r & rx_level_r);
        model_sam_clocks++;
        if (sample_value != rx_level_r) model_sam_overrides++;
      end
      sam_first_taken_nxt  = sam_first_taken_r;
      sam_second_taken_nxt = sam_second_taken_r;
      sam_first_value_nxt  = sam_first_value_r;
      sam_second_value_nxt = sam_second_value_r;
      if ((action != ACT_NONE) || sample_now) begin
        sam_first_taken_nxt  = 1'b0;
        sam_second_taken_nxt = 1'b0;
      end else begin
        if (position_r == sam_first_r) begin
          sam_first_taken_nxt = 1'b1;
          sam_first_value_nxt = rx_level_r;
        end
        if (position_r == sam_second_r) begin
          sam_second_taken_nxt = 1'b1;
          sam_second_value_nxt = rx_level_r;
        end
      end

      // ---- segment machine ----
      case (action)
        ACT_RESTART, ACT_NEW_BIT: begin
          position_nxt = 1;
          segment_nxt  = segment_e'(table_segment(1));
        end
        ACT_LENGTHEN: begin
          position_nxt = edge_pos + 1 - sjw_clks_r;
          segment_nxt = segment_e'((int'(segment_r) > table_segment(position_nxt)) ?
                                   int'(segment_r) : table_segment(position_nxt));
        end
        ACT_SHORTEN: begin
          shortened = edge_pos + 1 + sjw_clks_r;
          position_nxt = (shortened == bit_len) ? 0 : shortened;
          segment_nxt = (position_nxt == 0) ? SEG_SYNC : SEG_PHASE2;
        end
        default: begin
          position_nxt = (position_r == bit_last_r) ? 0 : position_r + 1;
          if (position_nxt == 0) segment_nxt = SEG_SYNC;
          else if (sample_now || (segment_r == SEG_PHASE2)) segment_nxt = SEG_PHASE2;
          else
            segment_nxt = segment_e'((int'(segment_r) > table_segment(
              position_nxt
            )) ? int'(segment_r) : table_segment(
              position_nxt
            ));
        end
      endcase

      // ---- receive filter: a new level needs P + 1 consecutive samples of its input, the
      // synchronized pin or, in internal loopback, the transmit level ----
      filter_in = (mode == MODE_LOOPBACK_INTERNAL) ? tx_level_r : rx_sync;
      rx_level_nxt = rx_level_r;
      rx_fall_nxt = 1'b0;
      rx_count_nxt = 0;
      if (filter_in != rx_level_r) begin
        if (rx_count_r >= prescaler_r) begin
          rx_level_nxt = filter_in;
          rx_fall_nxt  = (filter_in == DOMINANT);
        end else begin
          rx_count_nxt = rx_count_r + 1;
        end
      end

      // ---- bus monitor: counts the sample value ----
      recessive_count_nxt = recessive_count_r;
      hs_enable_nxt = hs_enable_r;
      bus_idle_nxt = bus_idle_r;
      if (sample_now) begin
        recessive_count_nxt = (sample_value == RECESSIVE) ?
            saturate_inc(recessive_count_r, BUS_IDLE_SAT) : 0;
        hs_enable_nxt = (recessive_count_nxt >= HS_ENABLE_BITS);
        bus_idle_nxt = (recessive_count_nxt >= BUS_IDLE_BITS);
      end
      bus_timeout_set_nxt = 1'b0;
      if (rx_level_r == DOMINANT) begin
        bus_dom_run_nxt = saturate_inc(bus_dom_run_r, DOM_TIMEOUT_CLKS + 1);
        bus_timeout_nxt = bus_timeout_r || (bus_dom_run_r == DOM_TIMEOUT_CLKS);
        bus_timeout_set_nxt = (bus_dom_run_r == DOM_TIMEOUT_CLKS);
      end else begin
        bus_dom_run_nxt = 0;
        bus_timeout_nxt = 1'b0;
      end

      // ---- transmit control: transmit level, holds of the modes, pin flop ----
      bit_error_nxt = sample_now && tx_enable_r && (mode != MODE_LISTEN_ONLY) &&
          (tx_level_r != sample_value);
      tx_level_nxt = tx_level_r;
      tx_enable_nxt = tx_point_r ? i_tx_enable : tx_enable_r;
      tx_released_nxt = tx_released_r;
      tx_timeout_set_nxt = 1'b0;
      if ((tx_level_r == DOMINANT) && (tx_dom_run_r == DOM_TIMEOUT_CLKS)) begin
        tx_level_nxt = RECESSIVE;
        tx_released_nxt = 1'b1;
        tx_timeout_set_nxt = 1'b1;
      end else if (tx_point_r) begin
        if (tx_released_r) begin
          tx_level_nxt = RECESSIVE;
          if (i_tx_bit == RECESSIVE) tx_released_nxt = 1'b0;
        end else begin
          tx_level_nxt = i_tx_bit;
        end
      end
      if (mode == MODE_LISTEN_ONLY) tx_level_nxt = RECESSIVE;
      can_tx_nxt = ((mode == MODE_LISTEN_ONLY) || (mode == MODE_LOOPBACK_INTERNAL)) ? RECESSIVE :
          tx_level_nxt;
      tx_dom_run_nxt = (tx_level_r == DOMINANT) ? tx_dom_run_r + 1 : 0;

      // ---- loop-delay measurement: from the pin going dominant to the first filtered fall ----
      loop_armed_nxt = loop_armed_r;
      loop_count_nxt = (loop_count_r >= COUNT16_MAX) ? COUNT16_MAX : loop_count_r + 1;
      loop_valid_nxt = 1'b0;
      loop_late_nxt = 1'b0;
      loop_delay_nxt = loop_delay_r;
      if (loop_armed_r && rx_fall_r) begin
        loop_armed_nxt = 1'b0;
        if (loop_count_r >= prescaler_r + LOOP_DELAY_FIXED_CLKS) begin
          loop_valid_nxt = 1'b1;
          loop_delay_nxt = loop_count_r - prescaler_r - LOOP_DELAY_FIXED_CLKS;
          loop_late_nxt  = (segment_r == SEG_PHASE1) || (segment_r == SEG_PHASE2);
        end
      end else if (loop_armed_r && sample_now) begin
        loop_armed_nxt = 1'b0;
      end
      if ((can_tx_r == RECESSIVE) && (can_tx_nxt == DOMINANT)) begin
        loop_armed_nxt = 1'b1;
        loop_count_nxt = 0;
      end

      // ---- SPI slave ----
      sclk_rise = sclk_sync && !sclk_prev_r;
      cs_fall = !cs_sync && cs_prev_r;
      cs_rise = cs_sync && !cs_prev_r;
      armed_nxt = armed_r || (cs_sync && sync_real2_r);
      in_frame_nxt = in_frame_r;
      frame_crc_nxt = frame_crc_r;
      crc_nxt = crc_r;
      frame_bits_nxt = frame_bits_r;
      shift_nxt = shift_r;
      command_nxt = command_r;
      wr_apply_nxt = 1'b0;
      drop_nxt = 1'b0;
      crc_error_nxt = 1'b0;
      frame_ok = 1'b0;
      frame_crc_error = 1'b0;
      applied_write = 1'b0;
      frame_bytes = frame_bits_r / BYTE_BITS;
      read_len = int'(staged_r[0]);
      if (cs_fall && armed_r) begin
        in_frame_nxt = 1'b1;
        frame_bits_nxt = 0;
        // the frame format is taken at the frame start
        frame_crc_nxt = crc_en_r;
        crc_nxt = CRC8_INIT;
      end
      if (in_frame_r && !cs_sync && sclk_rise) begin
        frame_bits_nxt = frame_bits_r + 1;
        shift_nxt = {shift_r[BYTE_BITS-2:0], mosi_sync};
        crc_nxt = crc8_bit(crc_r, mosi_sync);
        if ((frame_bits_nxt % BYTE_BITS) == 0) begin
          received   = shift_nxt;
          byte_index = frame_bits_nxt / BYTE_BITS - 1;
          if (byte_index == 0) begin
            command_nxt = received;
            if (!received[CMD_WRITE_BIT]) begin
              fetch_addr_r[1] = received[ADDR_W-1:0];
              fetch_left_r[1] = FETCH_WINDOW_CLKS;
              snapshot_left_r = FETCH_WINDOW_CLKS;
            end
          end else if (byte_index < MAX_FRAME_BYTES) begin
            staged_r[byte_index-1] = received;
            if (byte_index == 1) read_len = int'(received);
            // with CRC the byte after data byte j - 1 is D(j) only while j < LEN
            if (!command_r[CMD_WRITE_BIT] && (byte_index + 1 < MAX_FRAME_BYTES) &&
                (!frame_crc_r || (byte_index < read_len))) begin
              fetch_addr_r[byte_index+1] = (command_r[ADDR_W-1:0] + ADDR_W'(byte_index)) &
                  ADDR_MASK;
              fetch_left_r[byte_index+1] = FETCH_WINDOW_CLKS;
            end
          end
        end
      end
      if (in_frame_r && cs_rise) begin
        in_frame_nxt = 1'b0;
        if (frame_crc_r) model_crc_frames++;
        if (!(((frame_bits_r % BYTE_BITS) == 0) && (frame_bytes >= 2))) begin
          frame_ok = 1'b0;
        end else if (!frame_crc_r) begin
          frame_ok = (frame_bytes - 1 <= SPI_MAX_BYTES);
        end else if (command_r[CMD_WRITE_BIT]) begin
          // CMD, LEN, LEN data bytes, CRC: a residue other than 0 is a CRC error; with 0 the
          // frame still needs LEN in range and exactly LEN + 2 bytes after CMD
          if (crc_r != 8'h00) frame_crc_error = 1'b1;
          data_count = read_len;
          frame_ok = (crc_r == 8'h00) && (data_count >= 1) && (data_count <= SPI_MAX_BYTES) &&
              (frame_bytes - 1 == data_count + 2);
        end else begin
          frame_ok = (read_len >= 1) && (read_len <= SPI_MAX_BYTES) &&
              (frame_bytes - 1 == read_len + 1);
        end
        if (frame_crc_error) begin
          crc_error_nxt = 1'b1;
          model_crc_errors++;
        end else if (!frame_ok) begin
          drop_nxt = 1'b1;
          model_drops++;
          if (frame_crc_r) model_crc_drops++;
        end else if (command_r[CMD_WRITE_BIT]) begin
          applied_write = 1'b1;
          wr_apply_nxt  = 1'b1;
          model_writes++;
          if (frame_crc_r) model_crc_writes++;
          wr_addr_r = command_r[ADDR_W-1:0];
          if (frame_crc_r) begin
            // the data bytes follow LEN
            wr_count_r = read_len;
            for (int index = 0; index < WR_BYTES; index++) wr_data_r[index] = staged_r[index+1];
          end else begin
            wr_count_r = frame_bytes - 1;
            for (int index = 0; index < WR_BYTES; index++) wr_data_r[index] = staged_r[index];
          end
        end else begin
          model_reads++;
          check_read_frame(frame_crc_r ? read_len : frame_bytes - 1, frame_crc_r);
        end
      end
      // busy: from the synchronized CS_n fall of a tracked frame through the clock its rise is
      // seen, and for an applied write through the apply clock
      busy = (cs_fall && armed_r) || in_frame_r || wr_apply_r;

      // ---- register file; locked registers are judged by the lock in force before the frame
      clear_counters = 1'b0;
      lock_set = 1'b0;
      crc_en_nxt = crc_en_r;
      locked_hit = 1'b0;
      w1c_mask = '0;
      w1c2_mask = '0;
      shadow_written = 1'b0;
      shadow_nxt = shadow_r;
      shadow_mode_nxt = shadow_mode_r;
      shadow_parity_nxt = shadow_parity_r;
      irq_mask_nxt = irq_mask_r;
      irq_mask2_nxt = irq_mask2_r;
      if (wr_apply_r) begin
        for (int index = 0; index < wr_count_r; index++) begin
          logic [7:0] value;
          addr  = (wr_addr_r + ADDR_W'(index)) & ADDR_MASK;
          value = wr_data_r[index];
          if (lock_r && is_locked_register(addr)) begin
            locked_hit = 1'b1;
          end else begin
            case (addr)
              ADDR_CONTROL: begin
                if (value[CONTROL_CLEAR_COUNTERS]) clear_counters = 1'b1;
                if (value[CONTROL_LOCK]) lock_set = 1'b1;
                crc_en_nxt = value[CONTROL_SPI_CRC_EN];
              end
              ADDR_FLAGS: w1c_mask = w1c_mask | value[FLAG_COUNT-1:0];
              ADDR_IRQ_MASK: irq_mask_nxt = value[FLAG_COUNT-1:0];
              ADDR_FLAGS2: w1c2_mask = w1c2_mask | value[FLAG2_COUNT-1:0];
              ADDR_IRQ_MASK2: irq_mask2_nxt = value[FLAG2_COUNT-1:0];
              ADDR_SHADOW_PRESCALER: begin
                shadow_nxt.prescaler = value;
                shadow_parity_nxt[PARITY_PRESCALER] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_PROP_SEG: begin
                shadow_nxt.prop_seg = value;
                shadow_parity_nxt[PARITY_PROP_SEG] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_PHASE_SEG1: begin
                shadow_nxt.phase_seg1 = value;
                shadow_parity_nxt[PARITY_PHASE_SEG1] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_PHASE_SEG2: begin
                shadow_nxt.phase_seg2 = value;
                shadow_parity_nxt[PARITY_PHASE_SEG2] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_SJW: begin
                shadow_nxt.sjw = value;
                shadow_parity_nxt[PARITY_SJW] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_MODE: begin
                shadow_mode_nxt.mode = value;
                shadow_parity_nxt[PARITY_MODE] = field_parity(value);
                shadow_written = 1'b1;
              end
              ADDR_SHADOW_SAM: begin
                shadow_mode_nxt.sam = value;
                shadow_parity_nxt[PARITY_SAM] = field_parity(value);
                shadow_written = 1'b1;
              end
              default: ;
            endcase
          end
        end
      end
      locked_event = locked_hit;
      if (locked_event) model_locked_writes++;
      if (lock_set && !lock_r) model_lock_sets++;
      if (clear_counters) model_clears++;
      events = '0;
      events[FLAG_BIT_ERROR] = bit_error_r;
      events[FLAG_BUS_DOM_TIMEOUT] = bus_timeout_set_r;
      events[FLAG_TX_DOM_TIMEOUT] = tx_timeout_set_r;
      events[FLAG_CONFIG_REFUSED] = refused_r;
      events[FLAG_CONFIG_COMMITTED] = commit_r;
      events[FLAG_SPI_DROPPED] = drop_r;
      events[FLAG_RESYNC_LIMITED] = limited_r;
      flags_nxt = (flags_r & ~w1c_mask) | events;
      events2 = '0;
      events2[FLAG2_LOOP_DELAY_LATE] = loop_late_r;
      events2[FLAG2_LOCKED_WRITE] = locked_event;
      events2[FLAG2_CONFIG_FAULT] = 1'b0;
      events2[FLAG2_SPI_CRC_ERROR] = crc_error_r;
      flags2_nxt = (flags2_r & ~w1c2_mask) | events2;
      if (((w1c_mask & events) != '0) || ((w1c2_mask & events2) != '0)) w1c_with_event++;
      if (clear_counters && (bit_error_r || limited_r || drop_r || refused_r || phase_valid_r ||
                             hard_sync_r || resync_r || loop_valid_r || locked_event ||
                             crc_error_r)) begin
        clear_with_event++;
      end
      bit_error_count_nxt = bit_error_r ? saturate_inc(bit_error_count_r, COUNT16_MAX) :
          bit_error_count_r;
      limited_count_nxt = limited_r ? saturate_inc(limited_count_r, COUNT16_MAX) : limited_count_r;
      drop_count_nxt = drop_r ? saturate_inc(drop_count_r, COUNT8_MAX) : drop_count_r;
      refused_count_nxt = refused_r ? saturate_inc(refused_count_r, COUNT8_MAX) : refused_count_r;
      resync_count_nxt = resync_r ? saturate_inc(resync_count_r, COUNT16_MAX) : resync_count_r;
      hard_sync_count_nxt = hard_sync_r ? saturate_inc(hard_sync_count_r, COUNT16_MAX) :
          hard_sync_count_r;
      locked_count_nxt = locked_event ? saturate_inc(locked_count_r, COUNT8_MAX) : locked_count_r;
      crc_error_count_nxt = crc_error_r ? saturate_inc(crc_error_count_r, COUNT8_MAX) :
          crc_error_count_r;
      phase_last_nxt = phase_last_r;
      phase_max_nxt = phase_max_r;
      phase_late_max_nxt = phase_late_max_r;
      phase_early_max_nxt = phase_early_max_r;
      if (phase_valid_r) begin
        phase_last_nxt = PHASE_W'(phase_error_r);
        magnitude = (phase_error_r < 0) ? -phase_error_r : phase_error_r;
        if (magnitude > int'(phase_max_r)) phase_max_nxt = PHASE_W'(magnitude);
        if ((phase_error_r >= 0) && (phase_error_r > int'($signed(phase_late_max_r)))) begin
          phase_late_max_nxt = PHASE_W'(phase_error_r);
        end
        if ((phase_error_r < 0) && (phase_error_r < int'($signed(phase_early_max_r)))) begin
          phase_early_max_nxt = PHASE_W'(phase_error_r);
        end
      end
      loop_last_nxt = loop_last_r;
      loop_max_nxt  = loop_max_r;
      if (loop_valid_r) begin
        loop_last_nxt = LOOP_DELAY_W'(loop_delay_r);
        if (loop_delay_r > int'(loop_max_r)) loop_max_nxt = LOOP_DELAY_W'(loop_delay_r);
      end
      if (clear_counters) begin
        bit_error_count_nxt = 0;
        limited_count_nxt = 0;
        drop_count_nxt = 0;
        refused_count_nxt = 0;
        phase_last_nxt = '0;
        phase_max_nxt = '0;
        phase_late_max_nxt = '0;
        phase_early_max_nxt = '0;
        resync_count_nxt = 0;
        hard_sync_count_nxt = 0;
        loop_last_nxt = '0;
        loop_max_nxt = '0;
        locked_count_nxt = 0;
        crc_error_count_nxt = 0;
      end

      // ---- configuration commit: every condition of the clock, readiness exact ----
      do_commit = 1'b0;
      ready = (derive_age_r >= DERIVE_READY_CLKS);
      commit_base = pending_r && bit_end && bus_idle_r && (rx_count_r == 0) &&
          (rx_level_r == RECESSIVE);
      if (commit_base && !busy && !ready) ready_blocked_clocks++;
      if (commit_base && busy) busy_blocked_clocks++;
      if (commit_base && !busy && ready) begin
        do_commit = 1'b1;
        if (derive_age_r < DERIVE_READY_CLKS + bit_len) ready_edge_commits++;
      end

      // Read candidates of this clock (fetches opened in this clock included), before any update
      for (int index = 0; index < MAX_FRAME_BYTES; index++) begin
        if (fetch_left_r[index] > 0) begin
          fetch_value_r[index][FETCH_WINDOW_CLKS-fetch_left_r[index]] =
              reg_value(fetch_addr_r[index]);
          fetch_left_r[index]--;
        end
      end
      if (snapshot_left_r > 0) begin
        for (int index = 0; index < SNAPSHOT_BYTES; index++) begin
          snapshot_r[FETCH_WINDOW_CLKS-snapshot_left_r][index] =
              counter_value(ADDR_SNAPSHOT_FIRST + ADDR_W'(index));
        end
        snapshot_left_r--;
      end

      // ---- update every flop at the end of the clock ----
      rx_sync_r = rx_meta_r;
      rx_meta_r = i_can_rx;
      sclk_sync_r = sclk_meta_r;
      sclk_meta_r = i_spi_sclk;
      cs_sync_r = cs_meta_r;
      cs_meta_r = i_spi_cs_n;
      mosi_sync_r = mosi_meta_r;
      mosi_meta_r = i_spi_mosi;
      sync_real2_r = sync_real1_r;
      sync_real1_r = 1'b1;

      // The sampled bit is the sample value of the sample clock, taken before the filter moves
      if (sample_now) sampled_bit_r = sample_value;
      rx_level_r = rx_level_nxt;
      rx_fall_r = rx_fall_nxt;
      rx_count_r = rx_count_nxt;
      sam_first_taken_r = sam_first_taken_nxt;
      sam_second_taken_r = sam_second_taken_nxt;
      sam_first_value_r = sam_first_value_nxt;
      sam_second_value_r = sam_second_value_nxt;

      tx_point_r = tx_point_now;
      sample_point_r = sample_now;
      position_r = position_nxt;
      segment_r = segment_nxt;

      synced_r = (action != ACT_NONE) ? 1'b1 : (sample_now ? 1'b0 : synced_r);
      hard_sync_r = eligible && hs_enable_r;
      resync_r = eligible && !hs_enable_r && (action != ACT_NONE);
      limited_r = (action == ACT_LENGTHEN) || (action == ACT_SHORTEN);
      phase_valid_r = eligible && !hs_enable_r;
      if (eligible && !hs_enable_r) phase_error_r = edge_error;
      if (hard_sync_r) model_hard_syncs++;
      if (resync_r) model_resyncs++;
      if (limited_r) model_limited++;

      if (hs_enable_nxt && !hs_enable_r) model_hs_rises++;
      if (bus_idle_nxt && !bus_idle_r) model_idle_rises++;
      recessive_count_r = recessive_count_nxt;
      hs_enable_r = hs_enable_nxt;
      bus_idle_r = bus_idle_nxt;
      bus_dom_run_r = bus_dom_run_nxt;
      bus_timeout_r = bus_timeout_nxt;
      bus_timeout_set_r = bus_timeout_set_nxt;
      if (bus_timeout_set_nxt) model_bus_timeouts++;

      bit_error_r = bit_error_nxt;
      if (bit_error_nxt) model_bit_errors++;
      tx_level_r = tx_level_nxt;
      can_tx_r = can_tx_nxt;
      tx_enable_r = tx_enable_nxt;
      tx_released_r = tx_released_nxt;
      tx_timeout_set_r = tx_timeout_set_nxt;
      if (tx_timeout_set_nxt) model_tx_timeouts++;
      tx_dom_run_r = tx_dom_run_nxt;
      loop_armed_r = loop_armed_nxt;
      loop_count_r = loop_count_nxt;
      loop_valid_r = loop_valid_nxt;
      loop_delay_r = loop_delay_nxt;
      loop_late_r  = loop_late_nxt;
      if (loop_valid_nxt) model_loop_records++;
      if (loop_late_nxt) model_loop_late++;

      // o_irq is a flop loaded with the flags and masks it registers in the same clock, so it
      // rises with the flag and always equals "any flag set whose mask bit is set"
      irq_r = |(flags_nxt & irq_mask_nxt) || |(flags2_nxt & irq_mask2_nxt);
      flags_r = flags_nxt;
      irq_mask_r = irq_mask_nxt;
      flags2_r = flags2_nxt;
      irq_mask2_r = irq_mask2_nxt;
      lock_r = lock_r || lock_set;
      crc_en_r = crc_en_nxt;
      bit_error_count_r = bit_error_count_nxt;
      limited_count_r = limited_count_nxt;
      drop_count_r = drop_count_nxt;
      refused_count_r = refused_count_nxt;
      resync_count_r = resync_count_nxt;
      hard_sync_count_r = hard_sync_count_nxt;
      locked_count_r = locked_count_nxt;
      crc_error_count_r = crc_error_count_nxt;
      phase_last_r = phase_last_nxt;
      phase_max_r = phase_max_nxt;
      phase_late_max_r = phase_late_max_nxt;
      phase_early_max_r = phase_early_max_nxt;
      loop_last_r = loop_last_nxt;
      loop_max_r = loop_max_nxt;

      commit_r = 1'b0;
      refused_r = 1'b0;
      if (do_commit) apply_commit();
      shadow_r = shadow_nxt;
      shadow_mode_r = shadow_mode_nxt;
      shadow_parity_r = shadow_parity_nxt;
      if (shadow_written) begin
        pending_r = 1'b1;
        derive_age_r = 1;
      end else if (derive_age_r < AGE_MAX) begin
        derive_age_r++;
      end

      sclk_prev_r = sclk_sync;
      cs_prev_r = cs_sync;
      armed_r = armed_nxt;
      in_frame_r = in_frame_nxt;
      frame_crc_r = frame_crc_nxt;
      crc_r = crc_nxt;
      frame_bits_r = frame_bits_nxt;
      shift_r = shift_nxt;
      command_r = command_nxt;
      wr_apply_r = wr_apply_nxt;
      drop_r = drop_nxt;
      crc_error_r = crc_error_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // MISO as the master samples it: on the SCLK rise at the pins
  // ---------------------------------------------------------------------------------------------
  always @(negedge i_spi_cs_n) begin
    pin_bits = 0;
    for (int index = 0; index < MAX_FRAME_BYTES; index++) pin_bytes[index] = '0;
  end

  always @(posedge i_spi_sclk) begin
    if (!i_spi_cs_n) begin
      if (pin_bits < MAX_FRAME_BYTES * BYTE_BITS) begin
        pin_bytes[pin_bits/BYTE_BITS] = {
          pin_bytes[pin_bits/BYTE_BITS][BYTE_BITS-2:0], i_dut_spi_miso
        };
      end
      pin_bits++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scoreboard: mid-clock, after both the DUT and the model have settled
  // ---------------------------------------------------------------------------------------------
  task automatic compare_pin(input string name, input logic expected, input logic got);
    if (expected !== got) report_error($sformatf("%s expected %b got %b", name, expected, got));
  endtask

  always @(negedge i_clk) begin
    if (seen_reset) begin
      pin_checks++;
      compare_pin("o_tx_point", tx_point_r, i_dut_tx_point);
      compare_pin("o_sample_point", sample_point_r, i_dut_sample_point);
      compare_pin("o_sampled_bit", sampled_bit_r, i_dut_sampled_bit);
      compare_pin("o_bit_error", bit_error_r, i_dut_bit_error);
      compare_pin("o_hard_sync", hard_sync_r, i_dut_hard_sync);
      compare_pin("o_resync", resync_r, i_dut_resync);
      compare_pin("o_bus_idle", bus_idle_r, i_dut_bus_idle);
      compare_pin("o_hs_enabled", hs_enable_r, i_dut_hs_enabled);
      compare_pin("o_can_tx", can_tx_r, i_dut_can_tx);
      compare_pin("o_irq", irq_r, i_dut_irq);
      if (i_dut_mode !== active_mode_r.mode[1:0]) begin
        report_error($sformatf("o_mode expected %0d got %0d", active_mode_r.mode[1:0], i_dut_mode));
      end
      // The output enable follows the synchronized CS_n, with at most one more flop of lag
      if ((cs_sync_r == cs_prev_r) && (i_dut_spi_miso_oe !== !cs_sync_r)) begin
        report_error($sformatf("o_spi_miso_oe expected %b got %b", !cs_sync_r, i_dut_spi_miso_oe));
      end
      if (!i_dut_spi_miso_oe && (i_dut_spi_miso !== 1'b0)) begin
        report_error("o_spi_miso high while o_spi_miso_oe is low");
      end
      if ($isunknown(
              {
                i_dut_can_tx,
                i_dut_spi_miso,
                i_dut_spi_miso_oe,
                i_dut_tx_point,
                i_dut_sample_point,
                i_dut_sampled_bit,
                i_dut_bit_error,
                i_dut_hard_sync,
                i_dut_resync,
                i_dut_bus_idle,
                i_dut_hs_enabled,
                i_dut_irq,
                i_dut_mode
              }
          )) begin
        report_error("an output is unknown");
      end
    end
  end

  // Assertions
  always @(negedge i_clk) begin
    if (seen_reset && i_rst_n) begin
      assert (position_r <= bit_last_r)
      else $error("model: position %0d beyond the bit end %0d", position_r, bit_last_r);
      assert (!(tx_point_r && sample_point_r))
      else $error("model: transmit and sample point in one clock");
      assert (!((active_mode() == MODE_LISTEN_ONLY) && (tx_level_r == DOMINANT)))
      else $error("model: transmit level dominant in listen-only");
    end
  end

endmodule
