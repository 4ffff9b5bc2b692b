// Unit test of olive_sync_regs: reset values and access types of the whole map, both W1C flag
// registers with event-wins, both IRQ masks and o_irq, every counter with saturation and
// CLEAR_COUNTERS priority, phase-error and loop-delay statistics, the read snapshot, the
// configuration lock, shadow parity, multi-byte writes and the shadow outputs, for two parameter
// sets, against a reference model written from the specification.
`timescale 1ns / 1ps
module tb_regs;
  import olive_sync_pkg::*;
  import olive_sync_tb_cfg_model::*;

  localparam realtime HALF_PERIOD_NS = 12.5;
  localparam realtime INPUT_DELAY_NS = 1.0;
  localparam realtime READ_STEP_NS = 0.1;
  localparam realtime STIMULUS_AFTER_NS = 0.5;  // the stimulus resumes after the edge's checks
  localparam int WATCHDOG_CLOCKS = 3000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int NUM_SETS = 2;  // the first two parameter sets: the default and the longest bit
  localparam int NUM_ADDRS = 128;
  localparam int NUM_SHADOW = 7;  // five timing fields, mode, triple sampling
  localparam int NUM_SNAPSHOT = ADDR_SNAPSHOT_LAST - ADDR_SNAPSHOT_FIRST + 1;
  localparam int MAX_WRITE_BYTES = 8;
  localparam int BYTE_BITS = 8;
  localparam int COUNT16_MAX = 16'hFFFF;
  localparam int COUNT8_MAX = 8'hFF;
  localparam int RANDOM_CLOCKS = 150000;
  localparam int RANDOM_BLOCK_CLOCKS = 10000;  // random traffic alternates unlocked and lockable
  localparam int RANDOM_READS_PER_CLOCK = 6;
  localparam int PER_MILLE = 1000;
  localparam int STATUS_STABLE_CLOCKS = 2;
  localparam int SATURATION_EVENTS = COUNT16_MAX + 40;
  localparam int LOCKED_SATURATION_FRAMES = COUNT8_MAX + 30;
  localparam logic [DATA_W-1:0] FLAGS_DEFINED = 8'h7F;
  localparam logic [DATA_W-1:0] FLAGS2_DEFINED = 8'h0F;
  localparam logic [DATA_W-1:0] CLEAR_COUNTERS_BYTE = 8'h01;
  localparam logic [DATA_W-1:0] LOCK_BYTE = 8'h02;
  localparam logic [DATA_W-1:0] CONTROL_RESERVED_BITS = 8'hF8;

  // Live counter bytes in address order from ADDR_SNAPSHOT_FIRST
  localparam int SNAP_BIT_ERROR_LO = 0;
  localparam int SNAP_BIT_ERROR_HI = 1;
  localparam int SNAP_RESYNC_LIMITED_LO = 2;
  localparam int SNAP_RESYNC_LIMITED_HI = 3;
  localparam int SNAP_SPI_DROP = 4;
  localparam int SNAP_CONFIG_REFUSED = 5;
  localparam int SNAP_PHASE_LAST_LO = 6;
  localparam int SNAP_PHASE_LAST_HI = 7;
  localparam int SNAP_PHASE_MAX_LO = 8;
  localparam int SNAP_PHASE_MAX_HI = 9;
  localparam int SNAP_LATE_MAX_LO = 10;
  localparam int SNAP_LATE_MAX_HI = 11;
  localparam int SNAP_EARLY_MAX_LO = 12;
  localparam int SNAP_EARLY_MAX_HI = 13;
  localparam int SNAP_RESYNC_LO = 14;
  localparam int SNAP_RESYNC_HI = 15;
  localparam int SNAP_HARD_SYNC_LO = 16;
  localparam int SNAP_HARD_SYNC_HI = 17;
  localparam int SNAP_LOOP_LAST_LO = 18;
  localparam int SNAP_LOOP_LAST_HI = 19;
  localparam int SNAP_LOOP_MAX_LO = 20;
  localparam int SNAP_LOOP_MAX_HI = 21;
  localparam int SNAP_LOCKED_WRITE = 22;
  localparam int SNAP_SPI_CRC_ERROR = 23;

  // Shadow flops of regs that the upset test flips, by the names of the specification
  localparam int SHADOW_TARGET_TIMING = 0;
  localparam int SHADOW_TARGET_MODE = 1;
  localparam int SHADOW_TARGET_PARITY = 2;
  localparam int NUM_SHADOW_TARGETS = 3;
  localparam logic [63:0] INJECT_ONE = 64'd1;  // the flipped bit, shifted into place
  localparam int SHADOW_TARGET_BITS[NUM_SHADOW_TARGETS] = '{
      $bits(timing_t),
      $bits(mode_cfg_t),
      FIELD_PARITY_W
  };

  // The shadow-written strobe is accepted in the apply clock or in the clock after it (see the
  // report); the first strobe decides and every later one must follow it
  localparam int WRITTEN_UNKNOWN = 0;
  localparam int WRITTEN_IN_APPLY_CLOCK = 1;
  localparam int WRITTEN_AFTER_APPLY_CLOCK = 2;

  logic clk;
  logic rst_n;
  logic wr_apply;
  logic [ADDR_W-1:0] wr_addr;
  logic [3:0] wr_count;
  logic [8*SPI_MAX_BYTES_LIMIT-1:0] wr_data;
  logic [ADDR_W-1:0] rd_addr;
  logic rd_snapshot;
  logic in_bus_idle;
  logic in_hs_enable;
  logic in_shadow_pending;
  logic in_shadow_valid;
  logic in_bus_dom_timeout;
  logic in_tx_released;
  segment_e in_segment;
  logic in_fail_silent;
  logic ev_bit_error;
  logic ev_bus_dom_timeout_set;
  logic ev_tx_timeout_set;
  logic ev_cfg_refused;
  logic ev_cfg_commit;
  logic ev_spi_drop;
  logic ev_spi_crc_error;
  logic ev_resync_limited;
  logic ev_phase_valid;
  logic [PHASE_W-1:0] in_phase_error;
  logic ev_hard_sync;
  logic ev_resync;
  logic ev_loop_valid;
  logic [LOOP_DELAY_W-1:0] in_loop_delay;
  logic ev_loop_late;
  logic ev_config_fault_set;
  timing_t in_active;
  mode_cfg_t in_active_mode;
  logic [DATA_W-1:0] rd_data[NUM_SETS];
  timing_t shadow_out[NUM_SETS];
  mode_cfg_t shadow_mode_out[NUM_SETS];
  logic [FIELD_PARITY_W-1:0] shadow_parity_out[NUM_SETS];
  logic shadow_written[NUM_SETS];
  logic spi_crc_enable[NUM_SETS];
  logic irq[NUM_SETS];

  // Upset request, the same shadow flop bit in every instance: forced while high, released after
  logic shadow_force = 1'b0;
  int shadow_force_target = 0;
  int shadow_force_bit = 0;

  for (genvar inst = 0; inst < NUM_SETS; inst++) begin : g_dut
    olive_sync_regs #(
        .PRESCALER (SET_PRESCALER[inst]),
        .PROP_SEG  (SET_PROP_SEG[inst]),
        .PHASE_SEG1(SET_PHASE_SEG1[inst]),
        .PHASE_SEG2(SET_PHASE_SEG2[inst]),
        .SJW       (SET_SJW[inst])
    ) u_dut (
        .i_clk                (clk),
        .i_rst_n              (rst_n),
        .i_wr_apply           (wr_apply),
        .i_wr_addr            (wr_addr),
        .i_wr_count           (wr_count),
        .i_wr_data            (wr_data),
        .i_rd_addr            (rd_addr),
        .i_rd_snapshot        (rd_snapshot),
        .i_spi_crc_error      (ev_spi_crc_error),
        .o_rd_data            (rd_data[inst]),
        .i_bus_idle           (in_bus_idle),
        .i_hs_enable          (in_hs_enable),
        .i_shadow_pending     (in_shadow_pending),
        .i_shadow_valid       (in_shadow_valid),
        .i_bus_dom_timeout    (in_bus_dom_timeout),
        .i_tx_released        (in_tx_released),
        .i_segment            (in_segment),
        .i_fail_silent        (in_fail_silent),
        .i_bit_error          (ev_bit_error),
        .i_bus_dom_timeout_set(ev_bus_dom_timeout_set),
        .i_tx_timeout_set     (ev_tx_timeout_set),
        .i_cfg_refused        (ev_cfg_refused),
        .i_cfg_commit         (ev_cfg_commit),
        .i_spi_drop           (ev_spi_drop),
        .i_resync_limited     (ev_resync_limited),
        .i_phase_valid        (ev_phase_valid),
        .i_phase_error        (in_phase_error),
        .i_hard_sync          (ev_hard_sync),
        .i_resync             (ev_resync),
        .i_loop_valid         (ev_loop_valid),
        .i_loop_delay         (in_loop_delay),
        .i_loop_late          (ev_loop_late),
        .i_config_fault_set   (ev_config_fault_set),
        .i_active             (in_active),
        .i_active_mode        (in_active_mode),
        .o_shadow             (shadow_out[inst]),
        .o_shadow_mode        (shadow_mode_out[inst]),
        .o_shadow_parity      (shadow_parity_out[inst]),
        .o_shadow_written     (shadow_written[inst]),
        .o_spi_crc_enable     (spi_crc_enable[inst]),
        .o_irq                (irq[inst])
    );

    // An upset: the flop is forced to its value with one bit inverted for one clock, then
    // released; it keeps that value after the release, as a flop hit by a single-event upset does
    timing_t upset_shadow;
    mode_cfg_t upset_shadow_mode;
    logic [FIELD_PARITY_W-1:0] upset_shadow_parity;
    always @(shadow_force) begin
      if (shadow_force) begin
        case (shadow_force_target)
          SHADOW_TARGET_TIMING:
          `OLIVE_SYNC_TB_UPSET(u_dut.shadow_r, upset_shadow, INJECT_ONE << shadow_force_bit)
          SHADOW_TARGET_MODE:
          `OLIVE_SYNC_TB_UPSET(u_dut.shadow_mode_r, upset_shadow_mode,
                               INJECT_ONE << shadow_force_bit)
          default:
          `OLIVE_SYNC_TB_UPSET(u_dut.shadow_parity_r, upset_shadow_parity,
                               INJECT_ONE << shadow_force_bit)
        endcase
      end else begin
        case (shadow_force_target)
          SHADOW_TARGET_TIMING: release u_dut.shadow_r;
          SHADOW_TARGET_MODE: release u_dut.shadow_mode_r;
          default: release u_dut.shadow_parity_r;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model. Shared by both instances except for the shadow registers.
  // ---------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] m_shadow[NUM_SETS][NUM_SHADOW];
  logic [NUM_SHADOW-1:0] m_shadow_parity[NUM_SETS];
  logic [FLAG_COUNT-1:0] m_flags;
  logic [FLAG_COUNT-1:0] m_mask;
  logic [FLAG2_COUNT-1:0] m_flags2;
  logic [FLAG2_COUNT-1:0] m_mask2;
  bit m_lock;
  bit m_crc_enable;
  logic [15:0] m_bit_error_count;
  logic [15:0] m_resync_limited_count;
  logic [7:0] m_drop_count;
  logic [7:0] m_refused_count;
  logic [15:0] m_phase_last;
  logic [15:0] m_phase_max;
  logic signed [15:0] m_late_max;
  logic signed [15:0] m_early_max;
  logic [15:0] m_resync_count;
  logic [15:0] m_hard_sync_count;
  logic [15:0] m_loop_last;
  logic [15:0] m_loop_max;
  logic [7:0] m_locked_write_count;
  logic [7:0] m_crc_error_count;
  logic [DATA_W-1:0] m_snapshot[NUM_SNAPSHOT];
  bit m_snapshot_known;  // a clear without a later snapshot leaves the held copy open
  logic m_irq;
  bit m_touch_prev;  // the previous clock's apply wrote a shadow register
  int written_convention;
  int status_stable;  // clocks the status inputs have been unchanged
  logic [2*DATA_W-1:0] status_prev;
  bit lock_allowed;  // random writes may set CONTROL.LOCK
  bit reads_wanted = 1'b0;  // the stimulus waits while the reads of its clock are checked
  int cycle_reads;  // reads of that clock: a count of random addresses, or -1 for the whole map

  longint clock_count;
  bit checking = 1'b0;
  int errors;
  int cases;
  int locked_frames;  // applied frames that carried a locked write
  int locked_bytes_ignored;
  int reads_checked;
  int shadow_upsets;

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS)
      $display("ERROR t=%0t clock=%0d %s", $realtime, clock_count, what);
  endtask

  function automatic logic [DATA_W-1:0] param_field(input int inst, input int index);
    case (index)
      0: return DATA_W'(SET_PRESCALER[inst]);
      1: return DATA_W'(SET_PROP_SEG[inst]);
      2: return DATA_W'(SET_PHASE_SEG1[inst]);
      3: return DATA_W'(SET_PHASE_SEG2[inst]);
      4: return DATA_W'(SET_SJW[inst]);
      default: return '0;  // NORMAL, triple sampling off
    endcase
  endfunction

  function automatic bit is_shadow_addr(input logic [ADDR_W-1:0] addr);
    return (addr >= ADDR_SHADOW_PRESCALER) && (addr <= ADDR_SHADOW_SAM);
  endfunction

  // The registers the lock protects: both IRQ masks and the shadow set
  function automatic bit is_locked_addr(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_IRQ_MASK) || (addr == ADDR_IRQ_MASK2) || is_shadow_addr(addr);
  endfunction

  function automatic logic [DATA_W-1:0] live_counter_byte(input int index);
    case (index)
      SNAP_BIT_ERROR_LO: return m_bit_error_count[7:0];
      SNAP_BIT_ERROR_HI: return m_bit_error_count[15:8];
      SNAP_RESYNC_LIMITED_LO: return m_resync_limited_count[7:0];
      SNAP_RESYNC_LIMITED_HI: return m_resync_limited_count[15:8];
      SNAP_SPI_DROP: return m_drop_count;
      SNAP_CONFIG_REFUSED: return m_refused_count;
      SNAP_PHASE_LAST_LO: return m_phase_last[7:0];
      SNAP_PHASE_LAST_HI: return m_phase_last[15:8];
      SNAP_PHASE_MAX_LO: return m_phase_max[7:0];
      SNAP_PHASE_MAX_HI: return m_phase_max[15:8];
      SNAP_LATE_MAX_LO: return m_late_max[7:0];
      SNAP_LATE_MAX_HI: return m_late_max[15:8];
      SNAP_EARLY_MAX_LO: return m_early_max[7:0];
      SNAP_EARLY_MAX_HI: return m_early_max[15:8];
      SNAP_RESYNC_LO: return m_resync_count[7:0];
      SNAP_RESYNC_HI: return m_resync_count[15:8];
      SNAP_HARD_SYNC_LO: return m_hard_sync_count[7:0];
      SNAP_HARD_SYNC_HI: return m_hard_sync_count[15:8];
      SNAP_LOOP_LAST_LO: return m_loop_last[7:0];
      SNAP_LOOP_LAST_HI: return m_loop_last[15:8];
      SNAP_LOOP_MAX_LO: return m_loop_max[7:0];
      SNAP_LOOP_MAX_HI: return m_loop_max[15:8];
      SNAP_LOCKED_WRITE: return m_locked_write_count;
      default: return m_crc_error_count;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] status_byte();
    logic [DATA_W-1:0] value;
    value = '0;
    value[STATUS_BUS_IDLE] = in_bus_idle;
    value[STATUS_HS_ENABLED] = in_hs_enable;
    value[STATUS_SHADOW_PENDING] = in_shadow_pending;
    value[STATUS_SHADOW_VALID] = in_shadow_valid;
    value[STATUS_BUS_DOM_TIMEOUT] = in_bus_dom_timeout;
    value[STATUS_TX_DOM_RELEASE] = in_tx_released;
    value[STATUS_SEGMENT_LSB+:2] = in_segment;
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] status2_byte();
    logic [DATA_W-1:0] value;
    value = '0;
    value[STATUS2_FAIL_SILENT] = in_fail_silent;
    value[STATUS2_MODE_LSB+:2] = in_active_mode.mode[1:0];
    value[STATUS2_SAM] = in_active_mode.sam[0];
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] control_byte();
    logic [DATA_W-1:0] value;
    value = '0;
    value[CONTROL_LOCK] = m_lock;
    value[CONTROL_SPI_CRC_EN] = m_crc_enable;
    return value;
  endfunction

  // Expected read data in the current clock; checkable is 0 where the specification leaves the
  // value open
  function automatic logic [DATA_W-1:0] model_read(input int inst, input logic [ADDR_W-1:0] addr,
                                                   output bit checkable);
    checkable = 1'b1;
    if ((addr >= ADDR_SNAPSHOT_FIRST) && (addr <= ADDR_SNAPSHOT_LAST)) begin
      // In the snapshot clock the first data byte is fetched too: it must be the value captured
      if (rd_snapshot) return live_counter_byte(int'(addr - ADDR_SNAPSHOT_FIRST));
      checkable = m_snapshot_known;
      return m_snapshot[addr-ADDR_SNAPSHOT_FIRST];
    end
    if (is_shadow_addr(addr)) return m_shadow[inst][addr-ADDR_SHADOW_PRESCALER];
    case (addr)
      ADDR_ID: return ID_VALUE;
      ADDR_VERSION: return VERSION_VALUE;
      ADDR_CONTROL: return control_byte();
      ADDR_STATUS: begin
        checkable = (status_stable >= STATUS_STABLE_CLOCKS);
        return status_byte();
      end
      ADDR_FLAGS: return DATA_W'(m_flags);
      ADDR_IRQ_MASK: return DATA_W'(m_mask);
      ADDR_FLAGS2: return DATA_W'(m_flags2);
      ADDR_IRQ_MASK2: return DATA_W'(m_mask2);
      ADDR_STATUS2: begin
        checkable = (status_stable >= STATUS_STABLE_CLOCKS);
        return status2_byte();
      end
      ADDR_ACTIVE_PRESCALER: return in_active.prescaler;
      ADDR_ACTIVE_PROP_SEG: return in_active.prop_seg;
      ADDR_ACTIVE_PHASE_SEG1: return in_active.phase_seg1;
      ADDR_ACTIVE_PHASE_SEG2: return in_active.phase_seg2;
      ADDR_ACTIVE_SJW: return in_active.sjw;
      ADDR_ACTIVE_MODE: return in_active_mode.mode;
      ADDR_ACTIVE_SAM: return in_active_mode.sam;
      default: return '0;
    endcase
  endfunction

  function automatic logic [15:0] saturating_add16(input logic [15:0] value);
    return (value == 16'(COUNT16_MAX)) ? value : value + 16'd1;
  endfunction

  function automatic logic [7:0] saturating_add8(input logic [7:0] value);
    return (value == 8'(COUNT8_MAX)) ? value : value + 8'd1;
  endfunction

  function automatic logic [15:0] magnitude16(input logic [15:0] value);
    return value[15] ? (~value + 16'd1) : value;
  endfunction

  task automatic model_clear_counters();
    m_bit_error_count = '0;
    m_resync_limited_count = '0;
    m_drop_count = '0;
    m_refused_count = '0;
    m_phase_last = '0;
    m_phase_max = '0;
    m_late_max = '0;
    m_early_max = '0;
    m_resync_count = '0;
    m_hard_sync_count = '0;
    m_loop_last = '0;
    m_loop_max = '0;
    m_locked_write_count = '0;
    m_crc_error_count = '0;
  endtask

  task automatic model_reset();
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      for (int index = 0; index < NUM_SHADOW; index++) begin
        m_shadow[inst][index] = param_field(inst, index);
        m_shadow_parity[inst][index] = odd_parity(param_field(inst, index));
      end
    end
    m_flags = '0;
    m_mask = '0;
    m_flags2 = '0;
    m_mask2 = '0;
    m_lock = 1'b0;
    m_crc_enable = 1'b0;
    model_clear_counters();
    for (int index = 0; index < NUM_SNAPSHOT; index++) m_snapshot[index] = '0;
    m_snapshot_known = 1'b1;
    m_irq = 1'b0;
    m_touch_prev = 1'b0;
  endtask

  // Next state from the inputs of the clock that has just ended
  task automatic model_step();
    logic [FLAG_COUNT-1:0] events;
    logic [FLAG2_COUNT-1:0] events2;
    logic [FLAG_COUNT-1:0] clear_bits;
    logic [FLAG2_COUNT-1:0] clear_bits2;
    logic [FLAG_COUNT-1:0] mask_next;
    logic [FLAG2_COUNT-1:0] mask2_next;
    logic [DATA_W-1:0] shadow_next[NUM_SHADOW];
    bit shadow_hit[NUM_SHADOW];
    bit clear_counters;
    bit touch;
    bit locked_write;
    bit lock_next;
    bit crc_enable_next;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data_byte;
    clear_bits = '0;
    clear_bits2 = '0;
    mask_next = m_mask;
    mask2_next = m_mask2;
    clear_counters = 1'b0;
    touch = 1'b0;
    locked_write = 1'b0;
    lock_next = m_lock;
    crc_enable_next = m_crc_enable;
    for (int index = 0; index < NUM_SHADOW; index++) begin
      shadow_next[index] = '0;
      shadow_hit[index]  = 1'b0;
    end
    if (wr_apply) begin
      for (int byte_index = 0; byte_index < int'(wr_count); byte_index++) begin
        addr = wr_addr + ADDR_W'(byte_index);
        data_byte = wr_data[BYTE_BITS*byte_index+:BYTE_BITS];
        // The lock in force before the frame decides for every byte of it
        if (m_lock && is_locked_addr(addr)) begin
          locked_write = 1'b1;
          locked_bytes_ignored++;
          continue;
        end
        case (addr)
          ADDR_CONTROL: begin
            if (data_byte[CONTROL_CLEAR_COUNTERS]) clear_counters = 1'b1;
            if (data_byte[CONTROL_LOCK]) lock_next = 1'b1;
            crc_enable_next = data_byte[CONTROL_SPI_CRC_EN];
          end
          ADDR_FLAGS: clear_bits = data_byte[FLAG_COUNT-1:0];
          ADDR_IRQ_MASK: mask_next = data_byte[FLAG_COUNT-1:0];
          ADDR_FLAGS2: clear_bits2 = data_byte[FLAG2_COUNT-1:0];
          ADDR_IRQ_MASK2: mask2_next = data_byte[FLAG2_COUNT-1:0];
          default: begin
            if (is_shadow_addr(addr)) begin
              shadow_next[addr-ADDR_SHADOW_PRESCALER] = data_byte;
              shadow_hit[addr-ADDR_SHADOW_PRESCALER] = 1'b1;
              touch = 1'b1;
            end
          end
        endcase
      end
    end
    if (locked_write) locked_frames++;
    events = '0;
    events[FLAG_BIT_ERROR] = ev_bit_error;
    events[FLAG_BUS_DOM_TIMEOUT] = ev_bus_dom_timeout_set;
    events[FLAG_TX_DOM_TIMEOUT] = ev_tx_timeout_set;
    events[FLAG_CONFIG_REFUSED] = ev_cfg_refused;
    events[FLAG_CONFIG_COMMITTED] = ev_cfg_commit;
    events[FLAG_SPI_DROPPED] = ev_spi_drop;
    events[FLAG_RESYNC_LIMITED] = ev_resync_limited;
    events2 = '0;
    events2[FLAG2_LOOP_DELAY_LATE] = ev_loop_late;
    events2[FLAG2_LOCKED_WRITE] = locked_write;
    events2[FLAG2_CONFIG_FAULT] = ev_config_fault_set;
    events2[FLAG2_SPI_CRC_ERROR] = ev_spi_crc_error;
    if (rd_snapshot) begin
      for (int index = 0; index < NUM_SNAPSHOT; index++)
      m_snapshot[index] = live_counter_byte(index);
      m_snapshot_known = 1'b1;
    end
    if (clear_counters) m_snapshot_known = 1'b0;
    m_flags = (m_flags & ~clear_bits) | events;
    m_mask = mask_next;
    m_flags2 = (m_flags2 & ~clear_bits2) | events2;
    m_mask2 = mask2_next;
    m_lock = lock_next;
    m_crc_enable = crc_enable_next;
    // o_irq is a flop loaded with the flags and masks as they are set: in every clock it equals
    // the OR of both flag registers masked, as they read in that clock
    m_irq = (|(m_flags & m_mask)) || (|(m_flags2 & m_mask2));
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      for (int index = 0; index < NUM_SHADOW; index++) begin
        if (shadow_hit[index]) begin
          m_shadow[inst][index] = shadow_next[index];
          m_shadow_parity[inst][index] = odd_parity(shadow_next[index]);
        end
      end
    end
    if (clear_counters) begin
      model_clear_counters();
    end else begin
      if (ev_bit_error) m_bit_error_count = saturating_add16(m_bit_error_count);
      if (ev_resync_limited) m_resync_limited_count = saturating_add16(m_resync_limited_count);
      if (ev_spi_drop) m_drop_count = saturating_add8(m_drop_count);
      if (ev_cfg_refused) m_refused_count = saturating_add8(m_refused_count);
      if (ev_phase_valid) begin
        m_phase_last = in_phase_error;
        if (magnitude16(in_phase_error) > m_phase_max) m_phase_max = magnitude16(in_phase_error);
        if (!in_phase_error[15]) begin
          if ($signed(in_phase_error) > m_late_max) m_late_max = $signed(in_phase_error);
        end else if ($signed(in_phase_error) < m_early_max) begin
          m_early_max = $signed(in_phase_error);
        end
      end
      if (ev_resync) m_resync_count = saturating_add16(m_resync_count);
      if (ev_hard_sync) m_hard_sync_count = saturating_add16(m_hard_sync_count);
      if (ev_loop_valid) begin
        m_loop_last = in_loop_delay;
        if (in_loop_delay > m_loop_max) m_loop_max = in_loop_delay;
      end
      if (locked_write) m_locked_write_count = saturating_add8(m_locked_write_count);
      if (ev_spi_crc_error) m_crc_error_count = saturating_add8(m_crc_error_count);
    end
    m_touch_prev = touch;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Clocking and comparison
  // ---------------------------------------------------------------------------------------------
  task automatic check_flops();
    logic [DATA_W-1:0] seen_field;
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      cases++;
      if (irq[inst] !== m_irq) begin
        report_error($sformatf(
                     "set %0d: o_irq %b expected %b (flags %h mask %h flags2 %h mask2 %h)",
                     inst,
                     irq[inst],
                     m_irq,
                     m_flags,
                     m_mask,
                     m_flags2,
                     m_mask2
                     ));
      end
      if (spi_crc_enable[inst] !== m_crc_enable) begin
        report_error(
            $sformatf(
            "set %0d: o_spi_crc_enable %b expected %b", inst, spi_crc_enable[inst], m_crc_enable));
      end
      for (int index = 0; index < NUM_SHADOW; index++) begin
        case (index)
          0: seen_field = shadow_out[inst].prescaler;
          1: seen_field = shadow_out[inst].prop_seg;
          2: seen_field = shadow_out[inst].phase_seg1;
          3: seen_field = shadow_out[inst].phase_seg2;
          4: seen_field = shadow_out[inst].sjw;
          5: seen_field = shadow_mode_out[inst].mode;
          default: seen_field = shadow_mode_out[inst].sam;
        endcase
        if (seen_field !== m_shadow[inst][index]) begin
          report_error($sformatf(
                       "set %0d: shadow field %0d output is %h expected %h",
                       inst,
                       index,
                       seen_field,
                       m_shadow[inst][index]
                       ));
        end
      end
      if (shadow_parity_out[inst] !== m_shadow_parity[inst]) begin
        report_error($sformatf(
                     "set %0d: o_shadow_parity %b expected %b",
                     inst,
                     shadow_parity_out[inst],
                     m_shadow_parity[inst]
                     ));
      end
    end
  endtask

  task automatic check_read(input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] expected;
    bit checkable;
    rd_addr = addr;
    #(READ_STEP_NS);
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      expected = model_read(inst, addr, checkable);
      if (!checkable) continue;
      cases++;
      reads_checked++;
      if (rd_data[inst] !== expected) begin
        report_error($sformatf(
                     "set %0d: read 0x%h gives 0x%h expected 0x%h%s",
                     inst,
                     addr,
                     rd_data[inst],
                     expected,
                     rd_snapshot ? " (in the snapshot clock)" : ""
                     ));
      end
    end
  endtask

  // The strobe seen in this clock against the write of this clock or of the clock before
  task automatic check_written(input bit touch_now);
    bit expect_now;
    for (int inst = 0; inst < NUM_SETS; inst++) begin
      if (written_convention == WRITTEN_UNKNOWN) begin
        if (shadow_written[inst] === 1'b1) begin
          if (touch_now) written_convention = WRITTEN_IN_APPLY_CLOCK;
          else if (m_touch_prev) written_convention = WRITTEN_AFTER_APPLY_CLOCK;
          else report_error($sformatf("set %0d: o_shadow_written without a shadow write", inst));
        end else if (m_touch_prev && !touch_now) begin
          report_error($sformatf("set %0d: no o_shadow_written for a shadow write", inst));
        end
        continue;
      end
      expect_now = (written_convention == WRITTEN_IN_APPLY_CLOCK) ? touch_now : m_touch_prev;
      cases++;
      if (shadow_written[inst] !== expect_now) begin
        report_error(
            $sformatf(
            "set %0d: o_shadow_written %b expected %b", inst, shadow_written[inst], expect_now));
      end
    end
  endtask

  // A write touches the shadow when it carries a shadow byte and the lock was not set before it
  function automatic bit apply_touches_shadow();
    logic [ADDR_W-1:0] addr;
    if (!wr_apply || m_lock) return 1'b0;
    for (int byte_index = 0; byte_index < int'(wr_count); byte_index++) begin
      addr = wr_addr + ADDR_W'(byte_index);
      if (is_shadow_addr(addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One clock with the inputs already set: reads checked within it, then the closing edge
  // One clock with the inputs already set: the reads of this clock are checked, then the closing
  // edge comes and the model and the comparison of that edge have run when it returns. The checks
  // run in their own processes so that their code exists once.
  task automatic cycle(input int reads);
    cycle_reads  = reads;
    reads_wanted = 1'b1;
    wait (!reads_wanted);
    @(posedge clk);
    #(INPUT_DELAY_NS + STIMULUS_AFTER_NS);
    clear_strobes();
  endtask

  // Reads within the clock, after its inputs are set
  always begin
    wait (reads_wanted);
    pre_edge_checks(cycle_reads);
    reads_wanted = 1'b0;
  end

  task automatic pre_edge_checks(input int reads);
    bit touch_now;
    logic [ADDR_W-1:0] saved_addr;
    saved_addr = rd_addr;
    if ({status_byte(), status2_byte()} == status_prev) begin
      if (status_stable < STATUS_STABLE_CLOCKS) status_stable++;
    end else begin
      status_stable = 0;
    end
    status_prev = {status_byte(), status2_byte()};
    if (checking && rst_n) begin
      if (reads < 0) begin
        for (int addr = 0; addr < NUM_ADDRS; addr++) check_read(ADDR_W'(addr));
      end else begin
        for (int index = 0; index < reads; index++) check_read(random_address());
      end
      #(READ_STEP_NS);  // combinational outputs settle after the inputs of this clock
      touch_now = apply_touches_shadow();
      check_written(touch_now);
    end
    rd_addr = saved_addr;
  endtask

  // The model's next state from the inputs of the clock that has just ended, then the flops
  always @(posedge clk) begin
    #(INPUT_DELAY_NS);
    clock_count++;
    if (!rst_n) begin
      checking = 1'b1;
      model_reset();
    end else if (checking) begin
      model_step();
    end
    if (checking) check_flops();
  end

  function automatic logic [ADDR_W-1:0] random_address();
    case ($urandom_range(
        0, 7
    ))
      0: return ADDR_W'($urandom_range(0, NUM_ADDRS - 1));
      1, 2: return ADDR_W'($urandom_range(ADDR_SNAPSHOT_FIRST, ADDR_SNAPSHOT_LAST));
      3: return ADDR_W'($urandom_range(ADDR_ID, ADDR_IRQ_MASK2));
      4: return ADDR_W'($urandom_range(ADDR_SHADOW_PRESCALER, ADDR_SHADOW_SAM));
      5: return ADDR_W'($urandom_range(ADDR_STATUS2, ADDR_ACTIVE_SAM + 1));
      default: return ADDR_W'($urandom_range(ADDR_ID, ADDR_SNAPSHOT_LAST + 2));
    endcase
  endfunction

  task automatic clear_strobes();
    wr_apply = 1'b0;
    rd_snapshot = 1'b0;
    ev_bit_error = 1'b0;
    ev_bus_dom_timeout_set = 1'b0;
    ev_tx_timeout_set = 1'b0;
    ev_cfg_refused = 1'b0;
    ev_cfg_commit = 1'b0;
    ev_spi_drop = 1'b0;
    ev_spi_crc_error = 1'b0;
    ev_resync_limited = 1'b0;
    ev_phase_valid = 1'b0;
    ev_hard_sync = 1'b0;
    ev_resync = 1'b0;
    ev_loop_valid = 1'b0;
    ev_loop_late = 1'b0;
    ev_config_fault_set = 1'b0;
  endtask

  task automatic run_clocks(input int count, input int reads);
    for (int index = 0; index < count; index++) cycle(reads);
  endtask

  task automatic apply_reset(input int clocks);
    rst_n = 1'b0;
    run_clocks(clocks, 0);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  // Unless the lock may be set, a byte for CONTROL is sent with LOCK clear
  task automatic set_write(input logic [ADDR_W-1:0] addr, input int count, input logic [63:0] data);
    wr_apply = 1'b1;
    wr_addr  = addr;
    wr_count = 4'(count);
    wr_data  = data;
    if (!lock_allowed) begin
      for (int byte_index = 0; byte_index < count; byte_index++) begin
        if (addr + ADDR_W'(byte_index) == ADDR_CONTROL) begin
          wr_data[BYTE_BITS*byte_index+CONTROL_LOCK] = 1'b0;
        end
      end
    end
  endtask

  task automatic write_now(input logic [ADDR_W-1:0] addr, input int count, input logic [63:0] data);
    set_write(addr, count, data);
    cycle(RANDOM_READS_PER_CLOCK);
  endtask

  task automatic snapshot_now();
    rd_snapshot = 1'b1;
    cycle(0);
  endtask

  // Take a snapshot, with the snapshot range read in the snapshot clock, then read it all back
  task automatic snapshot_and_read();
    rd_snapshot = 1'b1;
    for (int addr = ADDR_SNAPSHOT_FIRST; addr <= ADDR_SNAPSHOT_LAST; addr++) begin
      check_read(ADDR_W'(addr));
    end
    cycle(0);
    for (int addr = ADDR_SNAPSHOT_FIRST; addr <= ADDR_SNAPSHOT_LAST; addr++) begin
      check_read(ADDR_W'(addr));
    end
    cycle(0);
  endtask

  task automatic set_status_random();
    in_bus_idle = $urandom_range(0, 1);
    in_hs_enable = $urandom_range(0, 1);
    in_shadow_pending = $urandom_range(0, 1);
    in_shadow_valid = $urandom_range(0, 1);
    in_bus_dom_timeout = $urandom_range(0, 1);
    in_tx_released = $urandom_range(0, 1);
    in_segment = segment_e'($urandom_range(0, 3));
    in_fail_silent = $urandom_range(0, 1);
  endtask

  task automatic set_status_reset_like();
    in_bus_idle = 1'b0;
    in_hs_enable = 1'b0;
    in_shadow_pending = 1'b0;
    in_shadow_valid = 1'b1;
    in_bus_dom_timeout = 1'b0;
    in_tx_released = 1'b0;
    in_segment = SEG_SYNC;
    in_fail_silent = 1'b0;
  endtask

  // Active mode fields as cfg drives them: mostly legal values, sometimes any byte
  function automatic mode_cfg_t random_active_mode();
    if ($urandom_range(0, 3) == 0) return mode_cfg_t'(16'($urandom));
    return random_legal_mode();
  endfunction

  task automatic set_events_random(input int per_mille);
    ev_bit_error = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_bus_dom_timeout_set = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_tx_timeout_set = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_cfg_refused = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_cfg_commit = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_spi_drop = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_spi_crc_error = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_resync_limited = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_phase_valid = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    in_phase_error = random_phase_error();
    ev_hard_sync = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_resync = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    ev_loop_valid = ($urandom_range(0, PER_MILLE - 1) < per_mille);
    in_loop_delay = random_loop_delay();
    // A late echo comes only with a loop-delay record
    ev_loop_late = ev_loop_valid && ($urandom_range(0, 1) == 1);
    ev_config_fault_set = ($urandom_range(0, PER_MILLE - 1) < per_mille);
  endtask

  function automatic logic [PHASE_W-1:0] random_phase_error();
    case ($urandom_range(
        0, 9
    ))
      0: return 16'h7FFF;
      1: return 16'h8000;
      2: return 16'hFFFF;
      3: return 16'h0000;
      4: return 16'h0001;
      5, 6: return PHASE_W'(int'($urandom_range(0, 2 * 16575)) - 16575);
      7: return PHASE_W'(int'($urandom_range(0, 40)) - 20);
      default: return PHASE_W'($urandom);
    endcase
  endfunction

  function automatic logic [LOOP_DELAY_W-1:0] random_loop_delay();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return LOOP_DELAY_W'($urandom_range(0, 60));
      3: return LOOP_DELAY_W'($urandom_range(0, 2000));
      default: return LOOP_DELAY_W'($urandom);
    endcase
  endfunction

  function automatic logic [63:0] random_data();
    return {$urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------------
  task automatic test_reset_values();
    set_status_reset_like();
    in_active = timing_from_ints(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1,
                                 DEFAULT_PHASE_SEG2, DEFAULT_SJW);
    in_active_mode = MODE_CFG_RESET;
    run_clocks(STATUS_STABLE_CLOCKS, 0);
    cycle(-1);
    cases++;
    rd_addr = ADDR_STATUS;
    #(READ_STEP_NS);
    if (rd_data[0] !== STATUS_RESET_VALUE) begin
      report_error($sformatf("STATUS after reset 0x%h expected 0x%h", rd_data[0], STATUS_RESET_VALUE
                   ));
    end
    cases++;
    rd_addr = ADDR_STATUS2;
    #(READ_STEP_NS);
    if (rd_data[0] !== STATUS2_RESET_VALUE) begin
      report_error($sformatf(
                   "STATUS2 after reset 0x%h expected 0x%h", rd_data[0], STATUS2_RESET_VALUE));
    end
    snapshot_and_read();
  endtask

  // Every address written alone with random data, the whole map read back after each
  task automatic test_access_types();
    for (int pass = 0; pass < 3; pass++) begin
      for (int addr = 0; addr < NUM_ADDRS; addr++) begin
        write_now(ADDR_W'(addr), 1, random_data());
        cycle(-1);
      end
      set_status_random();
      in_active = timing_t'({$urandom, 8'($urandom)});
      in_active_mode = mode_cfg_t'(16'($urandom));
      run_clocks(STATUS_STABLE_CLOCKS, 0);
      cycle(-1);
    end
  endtask

  // Flags: set by events, cleared by writing 1, an event in the clearing clock wins; IRQ masks
  task automatic test_flags_and_irq();
    for (int trial = 0; trial < 900; trial++) begin
      set_events_random(300);
      if ($urandom_range(0, 2) == 0) begin
        set_write(($urandom_range(0, 1) == 0) ? ADDR_FLAGS : ADDR_FLAGS2, 1, random_data());
      end else if ($urandom_range(0, 3) == 0) begin
        set_write(($urandom_range(0, 1) == 0) ? ADDR_IRQ_MASK : ADDR_IRQ_MASK2, 1, random_data());
      end else if ($urandom_range(0, 5) == 0) begin
        set_write(ADDR_FLAGS, 2, random_data());  // FLAGS and IRQ_MASK in one apply
      end else if ($urandom_range(0, 5) == 0) begin
        set_write(ADDR_FLAGS, 4, random_data());  // both flag and mask registers in one apply
      end
      cycle(2);
      if ($urandom_range(0, 3) == 0) begin
        rd_addr = ($urandom_range(0, 1) == 0) ? ADDR_FLAGS : ADDR_FLAGS2;
        cycle(0);
      end
    end
    // Every flag alone: set, cleared by a write of 1 with an event of the same flag
    for (int flag = 0; flag < FLAG_COUNT; flag++) begin
      write_now(ADDR_IRQ_MASK, 1, 64'(1 << flag));
      set_flag_event(flag);
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(3, RANDOM_READS_PER_CLOCK);
      set_flag_event(flag);
      set_write(ADDR_FLAGS, 1, 64'(FLAGS_DEFINED));  // clear and event in one clock: stays set
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(2, RANDOM_READS_PER_CLOCK);
      write_now(ADDR_FLAGS, 1, 64'(1 << flag));  // cleared
      run_clocks(3, RANDOM_READS_PER_CLOCK);
      write_now(ADDR_IRQ_MASK, 1, 64'(~(1 << flag)));
      set_flag_event(flag);
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(3, RANDOM_READS_PER_CLOCK);  // masked: no interrupt
      write_now(ADDR_FLAGS, 1, 64'(FLAGS_DEFINED));
      run_clocks(2, RANDOM_READS_PER_CLOCK);
    end
    write_now(ADDR_IRQ_MASK, 1, 64'(0));
    // The same for FLAGS2 and IRQ_MASK2; LOCKED_WRITE has its own case with the lock
    for (int flag = 0; flag < FLAG2_COUNT; flag++) begin
      if (flag == FLAG2_LOCKED_WRITE) continue;
      write_now(ADDR_IRQ_MASK2, 1, 64'(1 << flag));
      set_flag2_event(flag);
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(3, RANDOM_READS_PER_CLOCK);
      set_flag2_event(flag);
      set_write(ADDR_FLAGS2, 1, 64'(FLAGS2_DEFINED));  // clear and event in one clock
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(2, RANDOM_READS_PER_CLOCK);
      write_now(ADDR_FLAGS2, 1, 64'(1 << flag));  // cleared
      run_clocks(3, RANDOM_READS_PER_CLOCK);
      write_now(ADDR_IRQ_MASK2, 1, 64'(~(1 << flag)));
      set_flag2_event(flag);
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(3, RANDOM_READS_PER_CLOCK);  // masked: no interrupt
      write_now(ADDR_FLAGS2, 1, 64'(FLAGS2_DEFINED));
      run_clocks(2, RANDOM_READS_PER_CLOCK);
      // A flag of one register with the mask of the other: no interrupt
      write_now(ADDR_IRQ_MASK, 1, 64'(FLAGS_DEFINED));
      write_now(ADDR_IRQ_MASK2, 1, 64'(0));
      set_flag2_event(flag);
      cycle(RANDOM_READS_PER_CLOCK);
      run_clocks(2, RANDOM_READS_PER_CLOCK);
      write_now(ADDR_FLAGS2, 1, 64'(FLAGS2_DEFINED));
      write_now(ADDR_IRQ_MASK, 1, 64'(0));
    end
  endtask

  task automatic set_flag_event(input int flag);
    case (flag)
      FLAG_BIT_ERROR: ev_bit_error = 1'b1;
      FLAG_BUS_DOM_TIMEOUT: ev_bus_dom_timeout_set = 1'b1;
      FLAG_TX_DOM_TIMEOUT: ev_tx_timeout_set = 1'b1;
      FLAG_CONFIG_REFUSED: ev_cfg_refused = 1'b1;
      FLAG_CONFIG_COMMITTED: ev_cfg_commit = 1'b1;
      FLAG_SPI_DROPPED: ev_spi_drop = 1'b1;
      default: ev_resync_limited = 1'b1;
    endcase
  endtask

  task automatic set_flag2_event(input int flag);
    case (flag)
      FLAG2_LOOP_DELAY_LATE: begin
        ev_loop_valid = 1'b1;
        in_loop_delay = random_loop_delay();
        ev_loop_late  = 1'b1;
      end
      FLAG2_CONFIG_FAULT: ev_config_fault_set = 1'b1;
      default: ev_spi_crc_error = 1'b1;
    endcase
  endtask

  // Counters to saturation, phase errors, CLEAR_COUNTERS with events in the same clock
  task automatic test_counters();
    write_now(ADDR_CONTROL, 1, 64'(CLEAR_COUNTERS_BYTE));
    // One event every other clock, as strobes from the bit timing come
    for (int event_index = 0; event_index < SATURATION_EVENTS; event_index++) begin
      ev_bit_error = 1'b1;
      ev_resync_limited = (event_index % 3 != 2);
      ev_spi_drop = (event_index < 300);
      ev_cfg_refused = (event_index < 300) && (event_index % 2 == 0);
      ev_spi_crc_error = (event_index < 300) && (event_index % 3 == 0) || (event_index > 600);
      ev_resync = (event_index % 5 != 4);
      ev_hard_sync = 1'b1;
      if ((event_index > COUNT16_MAX - 10) || ((event_index > 250) && (event_index < 520))
          || (event_index % 4096 == 0)) begin
        snapshot_and_read();
      end else begin
        cycle(0);
        cycle(0);
      end
    end
    repeat (COUNT16_MAX / 2) begin
      ev_resync_limited = 1'b1;
      ev_resync = 1'b1;
      cycle(0);
      cycle(0);
    end
    snapshot_and_read();
    // Loop-delay records at the extremes
    for (int index = 0; index < LOOP_DELAY_W; index++) begin
      ev_loop_valid = 1'b1;
      in_loop_delay = LOOP_DELAY_W'(1 << index);
      cycle(0);
    end
    ev_loop_valid = 1'b1;
    in_loop_delay = '1;
    cycle(0);
    ev_loop_valid = 1'b1;
    in_loop_delay = 16'd7;
    cycle(0);
    snapshot_and_read();
    // Clear in the clock of events of every kind: the clear wins
    set_events_random(PER_MILLE);
    set_write(ADDR_CONTROL, 1, 64'(CLEAR_COUNTERS_BYTE));
    cycle(0);
    snapshot_and_read();
    // Each counter alone: an event in the clock of the clear is not counted
    for (int trial = 0; trial < 40; trial++) begin
      set_events_random(500);
      cycle(0);
      set_events_random(PER_MILLE);
      set_write(ADDR_CONTROL, 1, 64'(CLEAR_COUNTERS_BYTE));
      cycle(0);
      snapshot_and_read();
    end
    // CONTROL reads back only LOCK and SPI_CRC_EN after a write of 1, reserved bits do nothing
    write_now(ADDR_CONTROL, 1, 64'(CONTROL_RESERVED_BITS | CLEAR_COUNTERS_BYTE));
    run_clocks(2, -1);
    // Phase errors: LAST signed, MAX the largest magnitude, LATE_MAX and EARLY_MAX the extremes
    for (int trial = 0; trial < 400; trial++) begin
      ev_phase_valid = ($urandom_range(0, 1) == 0);
      in_phase_error = random_phase_error();
      if ($urandom_range(0, 60) == 0) set_write(ADDR_CONTROL, 1, 64'(CLEAR_COUNTERS_BYTE));
      cycle(0);
      if ($urandom_range(0, 3) == 0) snapshot_and_read();
    end
    snapshot_and_read();
    // Signed extremes in order: small, then growing late and early errors, then zero
    write_now(ADDR_CONTROL, 1, 64'(CLEAR_COUNTERS_BYTE));
    for (int step = 0; step < 40; step++) begin
      ev_phase_valid = 1'b1;
      case (step % 4)
        0: in_phase_error = PHASE_W'(step * 100);
        1: in_phase_error = PHASE_W'(-step * 100);
        2: in_phase_error = '0;
        default: in_phase_error = PHASE_W'(($urandom_range(0, 1) ? -1 : 1) * (step + 1));
      endcase
      cycle(0);
      snapshot_and_read();
    end
    snapshot_and_read();
  endtask

  // The frame reads its snapshot: counters change after it, the snapshot holds
  task automatic test_snapshot_hold();
    for (int trial = 0; trial < 200; trial++) begin
      set_events_random(500);
      snapshot_and_read();
      for (int index = 0; index < 20; index++) begin
        set_events_random(700);
        cycle(0);
        check_read(ADDR_W'($urandom_range(ADDR_SNAPSHOT_FIRST, ADDR_SNAPSHOT_LAST)));
      end
      for (int addr = ADDR_SNAPSHOT_FIRST; addr <= ADDR_SNAPSHOT_LAST; addr++) begin
        check_read(ADDR_W'(addr));
      end
      cycle(0);
    end
  endtask

  // Multi-byte writes from every start address, across RW, RO, W1C and unmapped registers and
  // across the wrap from 0x7F to 0x00
  task automatic test_multi_byte_writes();
    for (int addr = 0; addr < NUM_ADDRS; addr++) begin
      write_now(ADDR_W'(addr), int'($urandom_range(1, MAX_WRITE_BYTES)), random_data());
      cycle(-1);
    end
    for (int count = 1; count <= MAX_WRITE_BYTES; count++) begin
      write_now(ADDR_SHADOW_PRESCALER - ADDR_W'(count / 2), count, random_data());
      cycle(-1);
      write_now(ADDR_W'(NUM_ADDRS - count / 2 - 1), count, random_data());
      cycle(-1);
      write_now(ADDR_SHADOW_SAM - ADDR_W'(count / 2), count, random_data());
      cycle(-1);
    end
    // All seven shadow registers in one apply, back to back
    for (int trial = 0; trial < 50; trial++) begin
      write_now(ADDR_SHADOW_PRESCALER, (trial % 3 == 0) ? 5 : NUM_SHADOW, random_data());
      if (trial % 2 == 0) cycle(RANDOM_READS_PER_CLOCK);
    end
  endtask

  // The lock: locked registers ignored and not marking the shadow written, one count per frame,
  // the frame's other bytes applied, the lock before the frame in force, reset unlocks
  task automatic test_lock();
    logic [ADDR_W-1:0] start_addr;
    lock_allowed = 1'b1;
    apply_reset(1);
    set_events_random(0);
    cycle(-1);
    // A frame that sets LOCK and writes the shadow and masks is applied whole
    write_now(ADDR_CONTROL, MAX_WRITE_BYTES, random_data() | 64'(LOCK_BYTE));
    cycle(-1);
    write_now(ADDR_SHADOW_PRESCALER, NUM_SHADOW, random_data());
    write_now(ADDR_IRQ_MASK, 1, random_data());
    write_now(ADDR_IRQ_MASK2, 1, random_data());
    cycle(-1);
    // Writing 0 to LOCK does nothing; SPI_CRC_EN still follows
    write_now(ADDR_CONTROL, 1, 64'h00);
    write_now(ADDR_CONTROL, 1, 64'(8'h04));
    write_now(ADDR_CONTROL, 1, 64'h00);
    cycle(-1);
    // Each locked register alone, then every start address with every length
    for (int addr = ADDR_IRQ_MASK; addr <= ADDR_SHADOW_SAM; addr++) begin
      write_now(ADDR_W'(addr), 1, random_data());
      cycle(-1);
    end
    for (int addr = 0; addr <= ADDR_ACTIVE_SAM + 1; addr++) begin
      for (int count = 1; count <= MAX_WRITE_BYTES; count++) begin
        if ($urandom_range(0, 3) == 0) set_events_random(200);
        write_now(ADDR_W'(addr), count, random_data());
      end
      cycle(-1);
    end
    // Flag clears, CLEAR_COUNTERS and reads keep working; a clear in a locked frame wins over the
    // frame's own count, and its LOCKED_WRITE event wins over a clear of the flag
    write_now(ADDR_FLAGS2, 1, 64'(FLAGS2_DEFINED));
    write_now(ADDR_IRQ_MASK2, 1, 64'(FLAGS2_DEFINED));  // locked: the mask stays
    write_now(ADDR_FLAGS2, 2, {48'h0, 8'h0F, 8'(FLAGS2_DEFINED)});
    run_clocks(2, -1);
    write_now(ADDR_CONTROL, 4, {32'h0, 8'hFF, 8'hFF, 8'h00, 8'(CLEAR_COUNTERS_BYTE | LOCK_BYTE)});
    snapshot_and_read();
    write_now(ADDR_FLAGS, 2, {48'h0, 8'hFF, 8'(FLAGS_DEFINED)});
    cycle(-1);
    // The count saturates at 0xFF
    for (int frame = 0; frame < LOCKED_SATURATION_FRAMES; frame++) begin
      start_addr = ADDR_W'($urandom_range(ADDR_STATUS, ADDR_SHADOW_SAM));
      set_write(start_addr, int'($urandom_range(1, MAX_WRITE_BYTES)), random_data());
      if (start_addr + wr_count - 1 < ADDR_IRQ_MASK) wr_count = 4'(MAX_WRITE_BYTES);
      cycle(1);
      if ((frame > COUNT8_MAX - 4) || (frame % 64 == 0)) snapshot_and_read();
    end
    snapshot_and_read();
    // Reset unlocks: the shadow takes writes again
    apply_reset(1);
    write_now(ADDR_SHADOW_PRESCALER, NUM_SHADOW, random_data());
    write_now(ADDR_IRQ_MASK, 2, random_data());
    write_now(ADDR_IRQ_MASK2, 1, random_data());
    cycle(-1);
    // LOCKED_WRITE flag alone with the interrupt: set, cleared, masked
    write_now(ADDR_CONTROL, 1, 64'(LOCK_BYTE));
    write_now(ADDR_SHADOW_SJW, 1, random_data());
    run_clocks(3, RANDOM_READS_PER_CLOCK);
    write_now(ADDR_FLAGS2, 1, 64'(1 << FLAG2_LOCKED_WRITE));
    run_clocks(3, RANDOM_READS_PER_CLOCK);
    write_now(ADDR_SHADOW_MODE, 2, random_data());
    run_clocks(3, -1);
    apply_reset(1);
    lock_allowed = 1'b0;
    run_clocks(2, -1);
  endtask

  // Upsets in the shadow flops, forced from the testbench by hierarchical name: the stored parity is carried from the write, not recomputed, so an upset of a field leaves
  // o_shadow_parity as it was and an upset of a parity bit shows alone; a new write of the byte
  // stores its parity again
  // Shadow register index of a flop bit: timing_t holds PRESCALER in its top byte, mode_cfg_t the
  // mode in its top byte, the parity bits are in shadow register order
  function automatic int shadow_index_of(input int target, input int bit_index);
    case (target)
      SHADOW_TARGET_TIMING: return 4 - bit_index / BYTE_BITS;
      SHADOW_TARGET_MODE: return 6 - bit_index / BYTE_BITS;
      default: return bit_index;
    endcase
  endfunction

  task automatic test_shadow_upsets();
    int index;
    for (int target = 0; target < NUM_SHADOW_TARGETS; target++) begin
      for (int bit_index = 0; bit_index < SHADOW_TARGET_BITS[target]; bit_index++) begin
        index = shadow_index_of(target, bit_index);
        shadow_force_target = target;
        shadow_force_bit = bit_index;
        shadow_force = 1'b1;
        for (int inst = 0; inst < NUM_SETS; inst++) begin
          if (target == SHADOW_TARGET_PARITY) begin
            m_shadow_parity[inst][index] = !m_shadow_parity[inst][index];
          end else begin
            m_shadow[inst][index][bit_index%BYTE_BITS] = !m_shadow[inst][index][bit_index%BYTE_BITS];
          end
        end
        shadow_upsets++;
        cycle(-1);
        shadow_force = 1'b0;  // released: the upset persists, as in an upset flop
        run_clocks(int'($urandom_range(1, 3)), RANDOM_READS_PER_CLOCK);
        if (bit_index % 5 == 4) begin
          apply_reset(1);
        end else begin
          write_now(ADDR_SHADOW_PRESCALER + ADDR_W'(index), 1, random_data());
        end
        cycle(-1);
      end
    end
  endtask

  // Reset in operation: every register back to its reset value, no shadow-written strobe for
  // the reset itself nor for a write presented while reset is applied
  task automatic test_reset_in_operation();
    for (int trial = 0; trial < 6; trial++) begin
      write_now(ADDR_SHADOW_PRESCALER, NUM_SHADOW, random_data());
      if (trial % 2 == 0) begin
        lock_allowed = 1'b1;
        write_now(ADDR_CONTROL, 1, 64'(LOCK_BYTE | 8'h04));
        lock_allowed = 1'b0;
      end
      // Trials 1, 3 and 5: a shadow write in the clock just before reset
      run_clocks((trial % 2 == 1) ? 0 : 3, RANDOM_READS_PER_CLOCK);
      // Trials 2 to 5: a write presented while reset is applied
      if (trial >= 2) begin
        set_events_random(PER_MILLE);
        set_write(ADDR_SHADOW_PRESCALER - ADDR_W'(trial % 3), NUM_SHADOW - 2 + trial % 3,
                  random_data());
      end
      apply_reset(1 + trial / 4);
      run_clocks(3, RANDOM_READS_PER_CLOCK);
      test_reset_values();
    end
  endtask

  // Random traffic of everything, with reset in operation; blocks that may set the lock
  // alternate with blocks that start from reset and leave it clear
  task automatic test_random_traffic();
    for (int clock_index = 0; clock_index < RANDOM_CLOCKS; clock_index++) begin
      if (clock_index % RANDOM_BLOCK_CLOCKS == 0) begin
        lock_allowed = ((clock_index / RANDOM_BLOCK_CLOCKS) % 2 == 1);
        if (!lock_allowed) apply_reset(int'($urandom_range(1, 2)));
      end
      if ($urandom_range(0, 99) < 3) set_status_random();
      if ($urandom_range(0, 99) < 2) in_active = timing_t'({$urandom, 8'($urandom)});
      if ($urandom_range(0, 99) < 2) in_active_mode = random_active_mode();
      set_events_random(int'($urandom_range(0, 1)) ? 30 : 300);
      rd_snapshot = ($urandom_range(0, 99) < 4);
      if ($urandom_range(0, 99) < 6) begin
        set_write(random_address(), int'($urandom_range(1, MAX_WRITE_BYTES)), random_data());
        if ($urandom_range(0, 3) == 0) wr_data[BYTE_BITS*($urandom_range(0, 7))] = 1'b1;
        if (!lock_allowed) set_write(wr_addr, int'(wr_count), wr_data);
      end
      if ($urandom_range(0, 20000) == 0) apply_reset(int'($urandom_range(1, 3)));
      else cycle(RANDOM_READS_PER_CLOCK);
    end
    lock_allowed = 1'b0;
    clear_strobes();
    run_clocks(3, -1);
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
    string convention_text;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cases = 0;
    locked_frames = 0;
    locked_bytes_ignored = 0;
    reads_checked = 0;
    shadow_upsets = 0;
    clock_count = 0;
    checking = 1'b0;
    lock_allowed = 1'b0;
    reads_wanted = 1'b0;
    cycle_reads = 0;
    written_convention = WRITTEN_UNKNOWN;
    status_stable = 0;
    status_prev = '0;
    wr_addr = '0;
    wr_count = '0;
    wr_data = '0;
    rd_addr = '0;
    in_phase_error = '0;
    in_loop_delay = '0;
    set_status_reset_like();
    in_active = timing_from_ints(DEFAULT_PRESCALER, DEFAULT_PROP_SEG, DEFAULT_PHASE_SEG1,
                                 DEFAULT_PHASE_SEG2, DEFAULT_SJW);
    in_active_mode = MODE_CFG_RESET;
    clear_strobes();
    model_reset();
    rst_n = 1'b0;  // reset from power-up; the flops start from random values
    apply_reset(2 + int'($urandom_range(0, 2)));
    test_reset_values();
    test_access_types();
    test_flags_and_irq();
    test_counters();
    test_snapshot_hold();
    test_multi_byte_writes();
    test_lock();
    test_shadow_upsets();
    test_reset_in_operation();
    test_random_traffic();
    apply_reset(2);
    test_reset_values();
    case (written_convention)
      WRITTEN_IN_APPLY_CLOCK: convention_text = "in the apply clock";
      WRITTEN_AFTER_APPLY_CLOCK: convention_text = "in the clock after the apply";
      default: convention_text = "none";
    endcase
    $display("tb_regs: o_shadow_written seen %s", convention_text);
    $display("FIGURE tb_regs locked_frames=%0d locked_bytes_ignored=%0d", locked_frames,
             locked_bytes_ignored);
    $display("FIGURE tb_regs shadow_upsets=%0d (parity carried from the write)", shadow_upsets);
    $display("FIGURE tb_regs reads_checked=%0d clocks=%0d", reads_checked, clock_count);
    $display("RESULT tb_regs cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_regs: %0d errors", errors);
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_regs: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Outputs are known whenever the model checks them
  for (genvar inst = 0; inst < NUM_SETS; inst++) begin : g_assert
    logic irq_seen;
    logic written_seen;
    logic crc_enable_seen;
    logic [FIELD_PARITY_W-1:0] parity_seen;
    assign irq_seen = irq[inst];
    assign written_seen = shadow_written[inst];
    assign crc_enable_seen = spi_crc_enable[inst];
    assign parity_seen = shadow_parity_out[inst];
    assert property (@(posedge clk) disable iff (!rst_n || !checking) !$isunknown(
        {irq_seen, written_seen, crc_enable_seen, parity_seen}
    ))
    else $error("set %0d: o_irq, o_shadow_written, o_spi_crc_enable or parity unknown", inst);
  end

endmodule
