// Register file behind the SPI slave: identification, control with the configuration lock, status,
// two sticky flag registers with their interrupt masks, the shadow configuration with its per-field
// parity, saturating counters and synchronization statistics, and the read snapshot that keeps a
// multi-byte counter read consistent.
module olive_sync_regs
  import olive_sync_pkg::*;
#(
    parameter int PRESCALER  = DEFAULT_PRESCALER,
    parameter int PROP_SEG   = DEFAULT_PROP_SEG,
    parameter int PHASE_SEG1 = DEFAULT_PHASE_SEG1,
    parameter int PHASE_SEG2 = DEFAULT_PHASE_SEG2,
    parameter int SJW        = DEFAULT_SJW
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // SPI write and read port
    input  logic                                       i_wr_apply,
    input  logic      [                    ADDR_W-1:0] i_wr_addr,
    input  logic      [                           3:0] i_wr_count,
    input  logic      [DATA_W*SPI_MAX_BYTES_LIMIT-1:0] i_wr_data,
    input  logic      [                    ADDR_W-1:0] i_rd_addr,
    input  logic                                       i_rd_snapshot,
    output logic      [                    DATA_W-1:0] o_rd_data,
    input  logic                                       i_spi_crc_error,
    // Status levels
    input  logic                                       i_bus_idle,
    input  logic                                       i_hs_enable,
    input  logic                                       i_shadow_pending,
    input  logic                                       i_shadow_valid,
    input  logic                                       i_bus_dom_timeout,
    input  logic                                       i_tx_released,
    input  segment_e                                   i_segment,
    input  logic                                       i_fail_silent,
    // Event strobes
    input  logic                                       i_bit_error,
    input  logic                                       i_bus_dom_timeout_set,
    input  logic                                       i_tx_timeout_set,
    input  logic                                       i_cfg_refused,
    input  logic                                       i_cfg_commit,
    input  logic                                       i_spi_drop,
    input  logic                                       i_resync_limited,
    input  logic                                       i_phase_valid,
    input  logic      [                   PHASE_W-1:0] i_phase_error,
    input  logic                                       i_hard_sync,
    input  logic                                       i_resync,
    input  logic                                       i_loop_valid,
    input  logic      [              LOOP_DELAY_W-1:0] i_loop_delay,
    input  logic                                       i_loop_late,
    input  logic                                       i_config_fault_set,
    // Configuration sets
    input  timing_t                                    i_active,
    input  mode_cfg_t                                  i_active_mode,
    output timing_t                                    o_shadow,
    output mode_cfg_t                                  o_shadow_mode,
    output logic      [            FIELD_PARITY_W-1:0] o_shadow_parity,
    output logic                                       o_shadow_written,
    output logic                                       o_spi_crc_enable,
    output logic                                       o_irq
);

  localparam timing_t SHADOW_RESET = timing_from_ints(
      PRESCALER, PROP_SEG, PHASE_SEG1, PHASE_SEG2, SJW
  );
  localparam logic [FIELD_PARITY_W-1:0] SHADOW_PARITY_RESET = fields_parity(
      SHADOW_RESET, MODE_CFG_RESET
  );

  localparam int WR_DATA_W = DATA_W * SPI_MAX_BYTES_LIMIT;
  localparam int WR_COUNT_W = 4;
  localparam int BYTE_IDX_W = $clog2(SPI_MAX_BYTES_LIMIT);
  localparam logic [COUNT16_W-1:0] COUNT16_MAX = '1;
  localparam logic [COUNT8_W-1:0] COUNT8_MAX = '1;
  localparam logic [COUNT16_W-1:0] COUNT16_STEP = COUNT16_W'(1);
  localparam logic [COUNT8_W-1:0] COUNT8_STEP = COUNT8_W'(1);
  localparam logic [DATA_W-1:0] READ_ZERO = '0;
  localparam int SEGMENT_W = $bits(segment_e);
  localparam int MODE_W = $bits(op_mode_e);
  // Bits of CONTROL that read back; CLEAR_COUNTERS is an action and reads 0
  localparam logic [DATA_W-1:0] CONTROL_READ_MASK = DATA_W'((1 << CONTROL_LOCK) |
                                                           (1 << CONTROL_SPI_CRC_EN));

  // Counters and statistics at 0x18..0x2F, kept live and as the read snapshot
  typedef struct packed {
    logic [COUNT16_W-1:0]    bit_error_count;
    logic [COUNT16_W-1:0]    resync_limited_count;
    logic [COUNT8_W-1:0]     spi_drop_count;
    logic [COUNT8_W-1:0]     config_refused_count;
    logic [PHASE_W-1:0]      phase_error_last;
    logic [PHASE_W-1:0]      phase_error_max;
    logic [PHASE_W-1:0]      phase_error_late_max;
    logic [PHASE_W-1:0]      phase_error_early_max;
    logic [COUNT16_W-1:0]    resync_count;
    logic [COUNT16_W-1:0]    hard_sync_count;
    logic [LOOP_DELAY_W-1:0] loop_delay_last;
    logic [LOOP_DELAY_W-1:0] loop_delay_max;
    logic [COUNT8_W-1:0]     locked_write_count;
    logic [COUNT8_W-1:0]     spi_crc_error_count;
  } counters_t;

  // A register is written when its address is one of the i_wr_count bytes from i_wr_addr,
  // counted modulo 128 so that a frame wraps from 0x7F to 0x00
  function automatic logic wr_hit(input logic apply, input logic [ADDR_W-1:0] base,
                                  input logic [WR_COUNT_W-1:0] count,
                                  input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] offset;
    offset = addr - base;
    return apply && (offset < ADDR_W'(count)) && (offset < ADDR_W'(SPI_MAX_BYTES_LIMIT));
  endfunction

  function automatic logic [DATA_W-1:0] wr_byte(input logic [WR_DATA_W-1:0] data,
                                                input logic [ADDR_W-1:0] base,
                                                input logic [ADDR_W-1:0] addr);
    logic [BYTE_IDX_W-1:0] offset;
    logic [    DATA_W-1:0] value;
    // Only the low bits select the byte: wr_hit has already bounded the offset
    offset = BYTE_IDX_W'(addr - base);
    value  = '0;
    for (int byte_idx = 0; byte_idx < SPI_MAX_BYTES_LIMIT; byte_idx++) begin
      if (offset == BYTE_IDX_W'(byte_idx)) begin
        value = data[DATA_W*byte_idx+:DATA_W];
      end
    end
    return value;
  endfunction

  function automatic logic [COUNT16_W-1:0] sat_inc16(input logic [COUNT16_W-1:0] count);
    return (count == COUNT16_MAX) ? COUNT16_MAX : count + COUNT16_STEP;
  endfunction

  function automatic logic [COUNT8_W-1:0] sat_inc8(input logic [COUNT8_W-1:0] count);
    return (count == COUNT8_MAX) ? COUNT8_MAX : count + COUNT8_STEP;
  endfunction

  // Write decode: hits of the applied frame, before the lock
  logic                           wr_control;
  logic                           wr_flags;
  logic                           wr_irq_mask;
  logic                           wr_flags2;
  logic                           wr_irq_mask2;
  logic                           wr_prescaler;
  logic                           wr_prop_seg;
  logic                           wr_phase_seg1;
  logic                           wr_phase_seg2;
  logic                           wr_sjw;
  logic                           wr_mode;
  logic                           wr_sam;
  logic                           wr_locked_any;
  logic                           locked_write;
  logic                           shadow_wr_en;
  logic                           mask_wr_en;
  logic      [FIELD_PARITY_W-1:0] shadow_field_wr;
  logic      [        DATA_W-1:0] control_byte;
  logic      [    FLAG_COUNT-1:0] flags_byte;
  logic      [    FLAG_COUNT-1:0] irq_mask_byte;
  logic      [   FLAG2_COUNT-1:0] flags2_byte;
  logic      [   FLAG2_COUNT-1:0] irq_mask2_byte;
  logic      [        DATA_W-1:0] prescaler_byte;
  logic      [        DATA_W-1:0] prop_seg_byte;
  logic      [        DATA_W-1:0] phase_seg1_byte;
  logic      [        DATA_W-1:0] phase_seg2_byte;
  logic      [        DATA_W-1:0] sjw_byte;
  logic      [        DATA_W-1:0] mode_byte;
  logic      [        DATA_W-1:0] sam_byte;
  logic                           clear_counters;

  // State
  logic                           lock_r;
  logic                           lock_nxt;
  logic                           crc_en_r;
  logic                           crc_en_nxt;
  logic      [    FLAG_COUNT-1:0] flags_r;
  logic      [    FLAG_COUNT-1:0] flags_nxt;
  logic      [    FLAG_COUNT-1:0] flag_events;
  logic      [    FLAG_COUNT-1:0] irq_mask_r;
  logic      [    FLAG_COUNT-1:0] irq_mask_nxt;
  logic      [   FLAG2_COUNT-1:0] flags2_r;
  logic      [   FLAG2_COUNT-1:0] flags2_nxt;
  logic      [   FLAG2_COUNT-1:0] flag2_events;
  logic      [   FLAG2_COUNT-1:0] irq_mask2_r;
  logic      [   FLAG2_COUNT-1:0] irq_mask2_nxt;
  timing_t                        shadow_r;
  timing_t                        shadow_nxt;
  mode_cfg_t                      shadow_mode_r;
  mode_cfg_t                      shadow_mode_nxt;
  logic      [FIELD_PARITY_W-1:0] shadow_parity_r;
  logic      [FIELD_PARITY_W-1:0] shadow_parity_nxt;
  counters_t                      counters_r;
  counters_t                      counters_nxt;
  counters_t                      snapshot_r;
  counters_t                      snapshot_nxt;
  counters_t                      counters_read;
  logic                           irq_r;
  logic                           irq_nxt;
  logic      [       PHASE_W-1:0] phase_error_mag;
  logic                           phase_error_early;

  // Read path
  logic      [        DATA_W-1:0] control_read;
  logic      [        DATA_W-1:0] status_byte;
  logic      [        DATA_W-1:0] status2_byte;
  logic      [        DATA_W-1:0] rd_data;

  assign wr_control = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_CONTROL);
  assign wr_flags = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_FLAGS);
  assign wr_irq_mask = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_IRQ_MASK);
  assign wr_flags2 = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_FLAGS2);
  assign wr_irq_mask2 = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_IRQ_MASK2);
  assign wr_prescaler = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_PRESCALER);
  assign wr_prop_seg = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_PROP_SEG);
  assign wr_phase_seg1 = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_PHASE_SEG1);
  assign wr_phase_seg2 = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_PHASE_SEG2);
  assign wr_sjw = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_SJW);
  assign wr_mode = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_MODE);
  assign wr_sam = wr_hit(i_wr_apply, i_wr_addr, i_wr_count, ADDR_SHADOW_SAM);

  assign control_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_CONTROL);
  // Reserved bits of the flag and mask registers: their written values are discarded
  assign flags_byte = FLAG_COUNT'(wr_byte(i_wr_data, i_wr_addr, ADDR_FLAGS));
  assign irq_mask_byte = FLAG_COUNT'(wr_byte(i_wr_data, i_wr_addr, ADDR_IRQ_MASK));
  assign flags2_byte = FLAG2_COUNT'(wr_byte(i_wr_data, i_wr_addr, ADDR_FLAGS2));
  assign irq_mask2_byte = FLAG2_COUNT'(wr_byte(i_wr_data, i_wr_addr, ADDR_IRQ_MASK2));
  assign prescaler_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_PRESCALER);
  assign prop_seg_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_PROP_SEG);
  assign phase_seg1_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_PHASE_SEG1);
  assign phase_seg2_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_PHASE_SEG2);
  assign sjw_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_SJW);
  assign mode_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_MODE);
  assign sam_byte = wr_byte(i_wr_data, i_wr_addr, ADDR_SHADOW_SAM);

  assign clear_counters = wr_control && control_byte[CONTROL_CLEAR_COUNTERS];

  // The lock in force before the frame decides: lock_r changes only at the end of the apply clock,
  // so a frame that sets LOCK is still applied whole
  assign shadow_wr_en = !lock_r;
  assign mask_wr_en = !lock_r;
  assign wr_locked_any = wr_irq_mask || wr_irq_mask2 || wr_prescaler || wr_prop_seg ||
      wr_phase_seg1 || wr_phase_seg2 || wr_sjw || wr_mode || wr_sam;
  // One event per applied frame: the apply is a one-clock strobe
  assign locked_write = lock_r && wr_locked_any;

  // LOCK is set by a 1 and cleared only by reset; SPI_CRC_EN is a plain read-write bit
  assign lock_nxt = lock_r || (wr_control && control_byte[CONTROL_LOCK]);
  assign crc_en_nxt = wr_control ? control_byte[CONTROL_SPI_CRC_EN] : crc_en_r;

  // Shadow registers store any value, each with the odd parity of the byte written; the check is
  // at commit
  always_comb begin
    shadow_field_wr = '0;
    shadow_field_wr[PARITY_PRESCALER] = wr_prescaler;
    shadow_field_wr[PARITY_PROP_SEG] = wr_prop_seg;
    shadow_field_wr[PARITY_PHASE_SEG1] = wr_phase_seg1;
    shadow_field_wr[PARITY_PHASE_SEG2] = wr_phase_seg2;
    shadow_field_wr[PARITY_SJW] = wr_sjw;
    shadow_field_wr[PARITY_MODE] = wr_mode;
    shadow_field_wr[PARITY_SAM] = wr_sam;
    if (!shadow_wr_en) begin
      shadow_field_wr = '0;
    end
  end

  always_comb begin
    shadow_nxt = shadow_r;
    shadow_mode_nxt = shadow_mode_r;
    shadow_parity_nxt = shadow_parity_r;
    if (shadow_field_wr[PARITY_PRESCALER]) begin
      shadow_nxt.prescaler = prescaler_byte;
      shadow_parity_nxt[PARITY_PRESCALER] = field_parity(prescaler_byte);
    end
    if (shadow_field_wr[PARITY_PROP_SEG]) begin
      shadow_nxt.prop_seg = prop_seg_byte;
      shadow_parity_nxt[PARITY_PROP_SEG] = field_parity(prop_seg_byte);
    end
    if (shadow_field_wr[PARITY_PHASE_SEG1]) begin
      shadow_nxt.phase_seg1 = phase_seg1_byte;
      shadow_parity_nxt[PARITY_PHASE_SEG1] = field_parity(phase_seg1_byte);
    end
    if (shadow_field_wr[PARITY_PHASE_SEG2]) begin
      shadow_nxt.phase_seg2 = phase_seg2_byte;
      shadow_parity_nxt[PARITY_PHASE_SEG2] = field_parity(phase_seg2_byte);
    end
    if (shadow_field_wr[PARITY_SJW]) begin
      shadow_nxt.sjw = sjw_byte;
      shadow_parity_nxt[PARITY_SJW] = field_parity(sjw_byte);
    end
    if (shadow_field_wr[PARITY_MODE]) begin
      shadow_mode_nxt.mode = mode_byte;
      shadow_parity_nxt[PARITY_MODE] = field_parity(mode_byte);
    end
    if (shadow_field_wr[PARITY_SAM]) begin
      shadow_mode_nxt.sam = sam_byte;
      shadow_parity_nxt[PARITY_SAM] = field_parity(sam_byte);
    end
  end

  assign o_shadow_written = |shadow_field_wr;

  // Sticky flags: writing 1 clears, an event in the same clock wins
  always_comb begin
    flag_events = '0;
    flag_events[FLAG_BIT_ERROR] = i_bit_error;
    flag_events[FLAG_BUS_DOM_TIMEOUT] = i_bus_dom_timeout_set;
    flag_events[FLAG_TX_DOM_TIMEOUT] = i_tx_timeout_set;
    flag_events[FLAG_CONFIG_REFUSED] = i_cfg_refused;
    flag_events[FLAG_CONFIG_COMMITTED] = i_cfg_commit;
    flag_events[FLAG_SPI_DROPPED] = i_spi_drop;
    flag_events[FLAG_RESYNC_LIMITED] = i_resync_limited;
  end

  always_comb begin
    flag2_events = '0;
    flag2_events[FLAG2_LOOP_DELAY_LATE] = i_loop_late;
    flag2_events[FLAG2_LOCKED_WRITE] = locked_write;
    flag2_events[FLAG2_CONFIG_FAULT] = i_config_fault_set;
    flag2_events[FLAG2_SPI_CRC_ERROR] = i_spi_crc_error;
  end

  // One update for both flag registers, at register width: the unused upper bits stay 0
  function automatic logic [DATA_W-1:0] sticky_update(
      input logic [DATA_W-1:0] flags, input logic clear_write, input logic [DATA_W-1:0] clear_bits,
      input logic [DATA_W-1:0] events);
    logic [DATA_W-1:0] kept;
    kept = clear_write ? (flags & ~clear_bits) : flags;
    return kept | events;
  endfunction

  assign flags_nxt = FLAG_COUNT'(sticky_update(
      DATA_W'(flags_r), wr_flags, DATA_W'(flags_byte), DATA_W'(flag_events)
  ));
  assign flags2_nxt = FLAG2_COUNT'(sticky_update(
      DATA_W'(flags2_r), wr_flags2, DATA_W'(flags2_byte), DATA_W'(flag2_events)
  ));

  assign irq_mask_nxt = (wr_irq_mask && mask_wr_en) ? irq_mask_byte : irq_mask_r;
  assign irq_mask2_nxt = (wr_irq_mask2 && mask_wr_en) ? irq_mask2_byte : irq_mask2_r;

  // Registered from the next-state values, so o_irq follows the flag and mask registers with no
  // further lag
  assign irq_nxt = (|(flags_nxt & irq_mask_nxt)) || (|(flags2_nxt & irq_mask2_nxt));

  // |e| of the signed phase error; the most negative value maps to its unsigned magnitude
  assign phase_error_mag = i_phase_error[PHASE_W-1] ? (~i_phase_error + PHASE_W'(1)) :
      i_phase_error;
  assign phase_error_early = i_phase_error[PHASE_W-1];

  // Counters saturate; CLEAR_COUNTERS wins over an event in the same clock
  always_comb begin
    counters_nxt = counters_r;
    if (i_bit_error) begin
      counters_nxt.bit_error_count = sat_inc16(counters_r.bit_error_count);
    end
    if (i_resync_limited) begin
      counters_nxt.resync_limited_count = sat_inc16(counters_r.resync_limited_count);
    end
    if (i_spi_drop) begin
      counters_nxt.spi_drop_count = sat_inc8(counters_r.spi_drop_count);
    end
    if (i_cfg_refused) begin
      counters_nxt.config_refused_count = sat_inc8(counters_r.config_refused_count);
    end
    if (i_phase_valid) begin
      counters_nxt.phase_error_last = i_phase_error;
      if (phase_error_mag > counters_r.phase_error_max) begin
        counters_nxt.phase_error_max = phase_error_mag;
      end
      // LATE_MAX holds a value >= 0 and EARLY_MAX one <= 0, so each compare is of one sign
      if (!phase_error_early && (i_phase_error > counters_r.phase_error_late_max)) begin
        counters_nxt.phase_error_late_max = i_phase_error;
      end
      if (phase_error_early && ($signed(
              i_phase_error
          ) < $signed(
              counters_r.phase_error_early_max
          ))) begin
        counters_nxt.phase_error_early_max = i_phase_error;
      end
    end
    if (i_resync) begin
      counters_nxt.resync_count = sat_inc16(counters_r.resync_count);
    end
    if (i_hard_sync) begin
      counters_nxt.hard_sync_count = sat_inc16(counters_r.hard_sync_count);
    end
    if (i_loop_valid) begin
      counters_nxt.loop_delay_last = i_loop_delay;
      if (i_loop_delay > counters_r.loop_delay_max) begin
        counters_nxt.loop_delay_max = i_loop_delay;
      end
    end
    if (locked_write) begin
      counters_nxt.locked_write_count = sat_inc8(counters_r.locked_write_count);
    end
    if (i_spi_crc_error) begin
      counters_nxt.spi_crc_error_count = sat_inc8(counters_r.spi_crc_error_count);
    end
    if (clear_counters) begin
      counters_nxt = '0;
    end
  end

  // The snapshot takes the live values as they stand in the strobe clock
  assign snapshot_nxt = i_rd_snapshot ? counters_r : snapshot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
      crc_en_r <= 1'b0;
      flags_r <= '0;
      irq_mask_r <= '0;
      flags2_r <= '0;
      irq_mask2_r <= '0;
      shadow_r <= SHADOW_RESET;
      shadow_mode_r <= MODE_CFG_RESET;
      shadow_parity_r <= SHADOW_PARITY_RESET;
      counters_r <= '0;
      snapshot_r <= '0;
      irq_r <= 1'b0;
    end else begin
      lock_r <= lock_nxt;
      crc_en_r <= crc_en_nxt;
      flags_r <= flags_nxt;
      irq_mask_r <= irq_mask_nxt;
      flags2_r <= flags2_nxt;
      irq_mask2_r <= irq_mask2_nxt;
      shadow_r <= shadow_nxt;
      shadow_mode_r <= shadow_mode_nxt;
      shadow_parity_r <= shadow_parity_nxt;
      counters_r <= counters_nxt;
      snapshot_r <= snapshot_nxt;
      irq_r <= irq_nxt;
    end
  end

  // In the snapshot clock the slave fetches the first data byte: it reads the values being
  // captured, so a frame sees one consistent set from its first byte on
  assign counters_read = i_rd_snapshot ? counters_r : snapshot_r;

  // Read path: combinational for the address the slave presents
  always_comb begin
    control_read = '0;
    control_read[CONTROL_LOCK] = lock_r;
    control_read[CONTROL_SPI_CRC_EN] = crc_en_r;
  end

  always_comb begin
    status_byte = '0;
    status_byte[STATUS_BUS_IDLE] = i_bus_idle;
    status_byte[STATUS_HS_ENABLED] = i_hs_enable;
    status_byte[STATUS_SHADOW_PENDING] = i_shadow_pending;
    status_byte[STATUS_SHADOW_VALID] = i_shadow_valid;
    status_byte[STATUS_BUS_DOM_TIMEOUT] = i_bus_dom_timeout;
    status_byte[STATUS_TX_DOM_RELEASE] = i_tx_released;
    status_byte[STATUS_SEGMENT_LSB+:SEGMENT_W] = i_segment;
  end

  always_comb begin
    status2_byte = '0;
    status2_byte[STATUS2_FAIL_SILENT] = i_fail_silent;
    status2_byte[STATUS2_MODE_LSB+:MODE_W] = i_active_mode.mode[MODE_W-1:0];
    status2_byte[STATUS2_SAM] = i_active_mode.sam[0];
  end

  // One flat decode of the address, no nested selection
  always_comb begin
    unique case (i_rd_addr)
      ADDR_ID: rd_data = ID_VALUE;
      ADDR_VERSION: rd_data = VERSION_VALUE;
      ADDR_CONTROL: rd_data = control_read;
      ADDR_STATUS: rd_data = status_byte;
      ADDR_FLAGS: rd_data = DATA_W'(flags_r);
      ADDR_IRQ_MASK: rd_data = DATA_W'(irq_mask_r);
      ADDR_FLAGS2: rd_data = DATA_W'(flags2_r);
      ADDR_IRQ_MASK2: rd_data = DATA_W'(irq_mask2_r);
      ADDR_SHADOW_PRESCALER: rd_data = shadow_r.prescaler;
      ADDR_SHADOW_PROP_SEG: rd_data = shadow_r.prop_seg;
      ADDR_SHADOW_PHASE_SEG1: rd_data = shadow_r.phase_seg1;
      ADDR_SHADOW_PHASE_SEG2: rd_data = shadow_r.phase_seg2;
      ADDR_SHADOW_SJW: rd_data = shadow_r.sjw;
      ADDR_SHADOW_MODE: rd_data = shadow_mode_r.mode;
      ADDR_SHADOW_SAM: rd_data = shadow_mode_r.sam;
      ADDR_STATUS2: rd_data = status2_byte;
      ADDR_ACTIVE_PRESCALER: rd_data = i_active.prescaler;
      ADDR_ACTIVE_PROP_SEG: rd_data = i_active.prop_seg;
      ADDR_ACTIVE_PHASE_SEG1: rd_data = i_active.phase_seg1;
      ADDR_ACTIVE_PHASE_SEG2: rd_data = i_active.phase_seg2;
      ADDR_ACTIVE_SJW: rd_data = i_active.sjw;
      ADDR_ACTIVE_MODE: rd_data = i_active_mode.mode;
      ADDR_ACTIVE_SAM: rd_data = i_active_mode.sam;
      ADDR_BIT_ERROR_COUNT_LO: rd_data = counters_read.bit_error_count[DATA_W-1:0];
      ADDR_BIT_ERROR_COUNT_HI: rd_data = counters_read.bit_error_count[COUNT16_W-1:DATA_W];
      ADDR_RESYNC_LIMITED_COUNT_LO: rd_data = counters_read.resync_limited_count[DATA_W-1:0];
      ADDR_RESYNC_LIMITED_COUNT_HI:
      rd_data = counters_read.resync_limited_count[COUNT16_W-1:DATA_W];
      ADDR_SPI_DROP_COUNT: rd_data = counters_read.spi_drop_count;
      ADDR_CONFIG_REFUSED_COUNT: rd_data = counters_read.config_refused_count;
      ADDR_PHASE_ERROR_LAST_LO: rd_data = counters_read.phase_error_last[DATA_W-1:0];
      ADDR_PHASE_ERROR_LAST_HI: rd_data = counters_read.phase_error_last[PHASE_W-1:DATA_W];
      ADDR_PHASE_ERROR_MAX_LO: rd_data = counters_read.phase_error_max[DATA_W-1:0];
      ADDR_PHASE_ERROR_MAX_HI: rd_data = counters_read.phase_error_max[PHASE_W-1:DATA_W];
      ADDR_PHASE_ERROR_LATE_MAX_LO: rd_data = counters_read.phase_error_late_max[DATA_W-1:0];
      ADDR_PHASE_ERROR_LATE_MAX_HI: rd_data = counters_read.phase_error_late_max[PHASE_W-1:DATA_W];
      ADDR_PHASE_ERROR_EARLY_MAX_LO: rd_data = counters_read.phase_error_early_max[DATA_W-1:0];
      ADDR_PHASE_ERROR_EARLY_MAX_HI:
      rd_data = counters_read.phase_error_early_max[PHASE_W-1:DATA_W];
      ADDR_RESYNC_COUNT_LO: rd_data = counters_read.resync_count[DATA_W-1:0];
      ADDR_RESYNC_COUNT_HI: rd_data = counters_read.resync_count[COUNT16_W-1:DATA_W];
      ADDR_HARD_SYNC_COUNT_LO: rd_data = counters_read.hard_sync_count[DATA_W-1:0];
      ADDR_HARD_SYNC_COUNT_HI: rd_data = counters_read.hard_sync_count[COUNT16_W-1:DATA_W];
      ADDR_LOOP_DELAY_LAST_LO: rd_data = counters_read.loop_delay_last[DATA_W-1:0];
      ADDR_LOOP_DELAY_LAST_HI: rd_data = counters_read.loop_delay_last[LOOP_DELAY_W-1:DATA_W];
      ADDR_LOOP_DELAY_MAX_LO: rd_data = counters_read.loop_delay_max[DATA_W-1:0];
      ADDR_LOOP_DELAY_MAX_HI: rd_data = counters_read.loop_delay_max[LOOP_DELAY_W-1:DATA_W];
      ADDR_LOCKED_WRITE_COUNT: rd_data = counters_read.locked_write_count;
      ADDR_SPI_CRC_ERROR_COUNT: rd_data = counters_read.spi_crc_error_count;
      // Unmapped addresses read 0
      default: rd_data = READ_ZERO;
    endcase
  end

  assign o_rd_data = rd_data;
  assign o_shadow = shadow_r;
  assign o_shadow_mode = shadow_mode_r;
  assign o_shadow_parity = shadow_parity_r;
  assign o_spi_crc_enable = crc_en_r;
  assign o_irq = irq_r;

  // Assertions

  // Used only by the assertions: the parity of the shadow as it stands
  logic [FIELD_PARITY_W-1:0] shadow_parity_now;

  assign shadow_parity_now = fields_parity(shadow_r, shadow_mode_r);

  // Only an applied frame writes, and never a locked register while the lock is set
  a_mask_change_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      {irq_mask_r, irq_mask2_r}
  ) |-> $past(
      i_wr_apply && !lock_r
  ));

  a_shadow_written_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shadow_written |-> i_wr_apply);

  a_locked_no_shadow_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> !o_shadow_written);

  // The shadow set and its parity are loaded only in a clock that reports a shadow write; checked
  // on the next-state values, so an upset of the flops themselves is left to the commit check
  a_shadow_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({shadow_nxt, shadow_mode_nxt, shadow_parity_nxt} !=
       {shadow_r, shadow_mode_r, shadow_parity_r}) |-> o_shadow_written);

  // A written field carries the odd parity of the byte written to it
  a_shadow_parity_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shadow_written |=> ((shadow_parity_now ^ shadow_parity_r) & $past(
      shadow_field_wr
  )) == '0);

  // LOCK is cleared only by reset
  a_lock_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |=> lock_r);

  // A locked write is counted and flagged once per applied frame
  a_locked_write_on_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_write |-> i_wr_apply && lock_r);

  a_locked_write_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked_write |=> flags2_r[FLAG2_LOCKED_WRITE]);

  // The interrupt is a flop that equals "any flag set with its mask bit set", both registers
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == ((|(flags_r & irq_mask_r)) || (|(flags2_r & irq_mask2_r))));

  // An event always leaves its flag set, even against a clearing write
  a_event_sets_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flag_events != '0) |=> ((flags_r & $past(
      flag_events
  )) == $past(
      flag_events
  )));

  a_event_sets_flag2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (flag2_events != '0) |=> ((flags2_r & $past(
      flag2_events
  )) == $past(
      flag2_events
  )));

  // CLEAR_COUNTERS clears all of 0x18..0x2F whatever else happens in that clock
  a_clear_counters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_counters |=> (counters_r == '0));

  // Counters never wrap
  a_bit_error_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.bit_error_count == COUNT16_MAX) && !clear_counters
      |=> (counters_r.bit_error_count == COUNT16_MAX));

  a_limited_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.resync_limited_count == COUNT16_MAX) && !clear_counters
      |=> (counters_r.resync_limited_count == COUNT16_MAX));

  a_drop_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.spi_drop_count == COUNT8_MAX) && !clear_counters
      |=> (counters_r.spi_drop_count == COUNT8_MAX));

  a_refused_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.config_refused_count == COUNT8_MAX) && !clear_counters
      |=> (counters_r.config_refused_count == COUNT8_MAX));

  a_resync_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.resync_count == COUNT16_MAX) && !clear_counters
      |=> (counters_r.resync_count == COUNT16_MAX));

  a_hard_sync_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.hard_sync_count == COUNT16_MAX) && !clear_counters
      |=> (counters_r.hard_sync_count == COUNT16_MAX));

  a_locked_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.locked_write_count == COUNT8_MAX) && !clear_counters
      |=> (counters_r.locked_write_count == COUNT8_MAX));

  a_crc_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.spi_crc_error_count == COUNT8_MAX) && !clear_counters
      |=> (counters_r.spi_crc_error_count == COUNT8_MAX));

  // MAX never falls below the magnitude of LAST except through a clear
  a_phase_max_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_phase_valid && !clear_counters |=> (counters_r.phase_error_max >= $past(
      phase_error_mag
  )));

  // The signed extremes keep their sign: LATE_MAX >= 0, EARLY_MAX <= 0
  a_late_max_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !counters_r.phase_error_late_max[PHASE_W-1]);

  a_early_max_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (counters_r.phase_error_early_max == '0) || counters_r.phase_error_early_max[PHASE_W-1]);

  a_loop_max_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop_valid && !clear_counters
      |=> (counters_r.loop_delay_max >= counters_r.loop_delay_last));

  // The snapshot changes only on its strobe
  a_snapshot_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_rd_snapshot
  ) |-> $stable(
      snapshot_r
  ));

  // Reserved bits read 0
  a_reserved_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_rd_addr == ADDR_FLAGS) || (i_rd_addr == ADDR_IRQ_MASK)) |-> !o_rd_data[DATA_W-1]);

  a_reserved2_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_rd_addr == ADDR_FLAGS2) || (i_rd_addr == ADDR_IRQ_MASK2) || (i_rd_addr == ADDR_STATUS2))
      |-> (o_rd_data[DATA_W-1:FLAG2_COUNT] == '0));

  a_control_reserved_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_addr == ADDR_CONTROL) |-> ((o_rd_data & ~CONTROL_READ_MASK) == READ_ZERO));

endmodule
