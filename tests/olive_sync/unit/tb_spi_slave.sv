// Unit test of olive_sync_spi_slave behind the two-flop synchronizers, driven by the behavioral
// SPI master: framing, drop rules, staged writes, reads with snapshot and live fetch, MISO timing,
// busy and output enable, reset in the middle of a frame, for MAX_BYTES = 8 and a smaller limit;
// CRC-8 frames: good, bit-flipped, truncated and wrong-LEN writes, the frame verdicts of the
// independent CRC model, reads with LEN, the mode latched per frame.
`timescale 1ns / 1ps
module tb_spi_slave;
  import olive_sync_pkg::*;

  localparam realtime HALF_PERIOD_NS = 12.5;
  localparam realtime CLOCK_PERIOD_NS = 25.0;
  localparam realtime CLOCK_OFFSET_NS = 0.25;  // keeps clock edges off the master's whole-ns events
  localparam int WATCHDOG_CLOCKS = 6000000;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int NUM_DUTS = 2;
  localparam int DUT_FULL = 0;
  localparam int DUT_SMALL = 1;
  localparam int DUT_MAX_BYTES[NUM_DUTS] = '{8, 3};
  localparam int NUM_ADDRS = 128;
  localparam int NUM_SNAPSHOT = int'(ADDR_SNAPSHOT_LAST) - int'(ADDR_SNAPSHOT_FIRST) + 1;
  localparam int BYTE_BITS = 8;
  localparam int FRAME_MAX_BITS = 128;
  localparam int MAX_FRAME_BYTES = FRAME_MAX_BITS / BYTE_BITS;
  localparam int LONGEST_CHECKED_BITS = 8 + 8 * 8 + 8;
  localparam int MIN_GAP_NS = 100;  // 4 clocks
  localparam int MIN_HALF_PERIOD_NS = 100;  // 5 MHz
  localparam realtime MISO_SETUP_NS = 100.0;  // 4 clocks before the master's sampling edge
  localparam realtime MISO_HOLD_NS = 25.0;  // MISO never moves within a clock of an SCLK rise
  localparam int LIVE_MIN_SPACING_CLOCKS = 6;
  localparam int PER_MILLE = 1000;
  localparam int RANDOM_FRAMES = 700;
  localparam int RANDOM_CRC_FRAMES = 500;
  localparam int CRC_TRUNCATION_FRAMES = 40;
  localparam string CRC_VECTORS = "tests/cases/olive_sync/spi_crc_vectors.txt";
  localparam int CRC_VECTOR_MAX_BYTES = 64;

  // Expected o_busy in a clock
  localparam int BUSY_LOW = 0;
  localparam int BUSY_HIGH = 1;
  localparam int BUSY_OPEN = 2;

  logic clk;
  logic rst_n;
  logic sclk_pin;
  logic cs_n_pin;
  logic mosi_pin;
  logic miso_pin;
  logic sclk_sync;
  logic cs_n_sync;
  logic mosi_sync;
  logic [DATA_W-1:0] rd_data[NUM_DUTS];
  logic miso[NUM_DUTS];
  logic miso_oe[NUM_DUTS];
  logic [ADDR_W-1:0] rd_addr[NUM_DUTS];
  logic rd_snapshot[NUM_DUTS];
  logic wr_apply[NUM_DUTS];
  logic [ADDR_W-1:0] wr_addr[NUM_DUTS];
  logic [3:0] wr_count[NUM_DUTS];
  logic [8*SPI_MAX_BYTES_LIMIT-1:0] wr_data[NUM_DUTS];
  logic drop[NUM_DUTS];
  logic crc_error[NUM_DUTS];
  logic busy[NUM_DUTS];
  logic crc_enable;

  olive_sync_tb_spi_master u_master (
      .o_sclk(sclk_pin),
      .o_cs_n(cs_n_pin),
      .o_mosi(mosi_pin),
      .i_miso(miso_pin)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b0)
  ) u_sync_sclk (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(sclk_pin),
      .o_sync (sclk_sync)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b1)
  ) u_sync_cs_n (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(cs_n_pin),
      .o_sync (cs_n_sync)
  );

  olive_sync_sync #(
      .RESET_LEVEL(1'b0)
  ) u_sync_mosi (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_async(mosi_pin),
      .o_sync (mosi_sync)
  );

  for (genvar inst = 0; inst < NUM_DUTS; inst++) begin : g_dut
    olive_sync_spi_slave #(
        .MAX_BYTES(DUT_MAX_BYTES[inst])
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_sclk       (sclk_sync),
        .i_cs_n       (cs_n_sync),
        .i_mosi       (mosi_sync),
        .i_rd_data    (rd_data[inst]),
        .i_crc_enable (crc_enable),
        .o_miso       (miso[inst]),
        .o_miso_oe    (miso_oe[inst]),
        .o_rd_addr    (rd_addr[inst]),
        .o_rd_snapshot(rd_snapshot[inst]),
        .o_wr_apply   (wr_apply[inst]),
        .o_wr_addr    (wr_addr[inst]),
        .o_wr_count   (wr_count[inst]),
        .o_wr_data    (wr_data[inst]),
        .o_drop       (drop[inst]),
        .o_crc_error  (crc_error[inst]),
        .o_busy       (busy[inst])
    );
  end

  assign miso_pin = miso[DUT_FULL];

  // ---------------------------------------------------------------------------------------------
  // The register file as the bench plays it: live bytes, and per slave a snapshot of the counter
  // range taken on o_rd_snapshot; in the snapshot clock the range reads the values being taken
  // ---------------------------------------------------------------------------------------------
  logic [DATA_W-1:0] live_value[NUM_ADDRS];
  longint live_change_clock[NUM_ADDRS];
  logic [DATA_W-1:0] snapshot_value[NUM_DUTS][NUM_SNAPSHOT];

  function automatic bit in_snapshot_range(input logic [ADDR_W-1:0] addr);
    return (addr >= ADDR_SNAPSHOT_FIRST) && (addr <= ADDR_SNAPSHOT_LAST);
  endfunction

  for (genvar inst = 0; inst < NUM_DUTS; inst++) begin : g_regs
    always_comb begin
      if (in_snapshot_range(rd_addr[inst]) && !rd_snapshot[inst]) begin
        rd_data[inst] = snapshot_value[inst][rd_addr[inst]-ADDR_SNAPSHOT_FIRST];
      end else begin
        rd_data[inst] = live_value[rd_addr[inst]];
      end
    end

    always @(posedge clk) begin
      if (rd_snapshot[inst] === 1'b1) begin
        for (int index = 0; index < NUM_SNAPSHOT; index++) begin
          snapshot_value[inst][index] <= live_value[ADDR_SNAPSHOT_FIRST+index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model of the slave, clock by clock on the synchronized pins
  // ---------------------------------------------------------------------------------------------
  longint clock_count;
  bit live_changes_on;
  int errors;
  int cases;
  int frames_closed[NUM_DUTS];
  int frames_applied;
  int frames_dropped;
  int frames_read;
  int frames_reset;
  // CRC-mode outcomes of the full slave, as the model predicts them
  int crc_frames_applied;
  int crc_frames_error;
  int crc_frames_dropped;
  int crc_frames_read;
  int crc_flips_injected;
  int crc_flips_applied;
  int crc_vectors_checked;
  // Outcomes as the slaves showed them on their strobes
  int dut_applies[NUM_DUTS];
  int dut_drops[NUM_DUTS];
  int dut_crc_errors[NUM_DUTS];
  // Truncated CRC write frames: sent, and applied by either slave
  int crc_truncations_sent;
  int crc_truncations_matching;  // the last byte kept is the CRC of the bytes before it
  int crc_truncations_applied;
  int crc_matching_cuts_applied;  // of those, the cut just before the CRC byte
  // Frames of the independent model's list with its verdict for MAX_BYTES = 8
  logic [FRAME_MAX_BITS-1:0] vector_frame_bits[$];
  int vector_frame_bytes[$];
  string vector_frame_verdict[$];
  int crc_frame_vectors_checked;

  bit prev_cs_n;
  bit prev_sclk;
  logic prev_rst_n;  // reset as sampled by the edge that started this clock
  int clocks_since_reset;
  bit ignore_frame[NUM_DUTS];
  bit in_frame[NUM_DUTS];
  int frame_bits_count[NUM_DUTS];
  bit frame_bit[NUM_DUTS][FRAME_MAX_BITS];
  longint rise_clock[NUM_DUTS][FRAME_MAX_BITS];
  longint apply_due[NUM_DUTS];
  longint drop_due[NUM_DUTS];
  longint crc_error_due[NUM_DUTS];
  bit frame_crc_mode[NUM_DUTS];  // CONTROL.SPI_CRC_EN as the slave took it at the frame start
  logic [ADDR_W-1:0] apply_addr[NUM_DUTS];
  int apply_count[NUM_DUTS];
  logic [63:0] apply_data[NUM_DUTS];
  longint snapshot_window_first[NUM_DUTS];
  int snapshot_strobes[NUM_DUTS];
  longint busy_open_until[NUM_DUTS];
  // Register value at the clock a read byte is due for fetch, and at the clock after
  logic [DATA_W-1:0] fetch_early[NUM_DUTS][MAX_FRAME_BYTES];
  logic [DATA_W-1:0] fetch_late[NUM_DUTS][MAX_FRAME_BYTES];
  int fetch_late_byte[NUM_DUTS];
  bit busy_open_high[NUM_DUTS];

  // Pin-level view of the frame, from the master's side
  int pin_rises;
  bit pin_miso[NUM_DUTS][FRAME_MAX_BITS];
  realtime pin_frame_start;
  realtime pin_last_rise;
  realtime miso_change_time[NUM_DUTS];
  bit pin_frame_disturbed;  // reset seen during this frame: its MISO is not judged

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_PRINTED_ERRORS)
      $display("ERROR t=%0t clock=%0d %s", $realtime, clock_count, what);
  endtask

  function automatic logic [ADDR_W-1:0] frame_addr(input int inst);
    logic [ADDR_W-1:0] addr;
    for (int index = 0; index < ADDR_W; index++) addr[ADDR_W-1-index] = frame_bit[inst][1+index];
    return addr;
  endfunction

  function automatic logic [DATA_W-1:0] frame_byte(input int inst, input int byte_index);
    logic [DATA_W-1:0] value;
    for (int index = 0; index < BYTE_BITS; index++) begin
      value[BYTE_BITS-1-index] = frame_bit[inst][BYTE_BITS*byte_index+index];
    end
    return value;
  endfunction

  // Every bit the master sampled in a read frame against the register file: 0 during the command
  // byte, then each byte as it was when fetched
  task automatic check_read_bits(input int inst);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] expected;
    logic [DATA_W-1:0] expected_late;
    logic [DATA_W-1:0] got;
    int bits;
    int data_bytes;
    bits = frame_bits_count[inst];
    for (int index = 0; (index < BYTE_BITS) && (index < bits); index++) begin
      if (pin_miso[inst][index] !== 1'b0) begin
        report_error($sformatf(
                     "dut %0d: MISO %b in command bit %0d", inst, pin_miso[inst][index], index));
      end
    end
    data_bytes = (bits - BYTE_BITS + BYTE_BITS - 1) / BYTE_BITS;
    if (data_bytes > DUT_MAX_BYTES[inst]) data_bytes = DUT_MAX_BYTES[inst];
    for (int byte_index = 0; byte_index < data_bytes; byte_index++) begin
      addr = frame_addr(inst) + ADDR_W'(byte_index);
      if (in_snapshot_range(addr)) begin
        expected = snapshot_value[inst][addr-ADDR_SNAPSHOT_FIRST];
        expected_late = expected;
      end else begin
        expected = fetch_early[inst][byte_index];
        expected_late = fetch_late[inst][byte_index];
      end
      got = '0;
      for (int index = 0; index < BYTE_BITS; index++) begin
        got[BYTE_BITS-1-index] = pin_miso[inst][BYTE_BITS*(byte_index+1)+index];
      end
      // Only the bits the master clocked in
      for (int index = 0; index < BYTE_BITS; index++) begin
        if (BYTE_BITS * (byte_index + 1) + index >= bits) begin
          got[BYTE_BITS-1-index] = 1'b0;
          expected[BYTE_BITS-1-index] = 1'b0;
          expected_late[BYTE_BITS-1-index] = 1'b0;
        end
      end
      cases++;
      if ((got !== expected) && (got !== expected_late)) begin
        report_error($sformatf(
                     "dut %0d: read 0x%h byte %0d gives 0x%h expected 0x%h%s",
                     inst,
                     addr,
                     byte_index,
                     got,
                     expected,
                     (expected != expected_late) ? $sformatf(
                         " or 0x%h", expected_late
                     ) : ""
                     ));
      end
    end
  endtask

  // The bench's CRC-8, bit by bit as the slave shifts MOSI; checked against the vector file
  function automatic logic [7:0] model_crc_bit(input logic [7:0] crc, input bit data_bit);
    logic [7:0] shifted;
    shifted = crc << 1;
    return (crc[7] != data_bit) ? (shifted ^ 8'h07) : shifted;
  endfunction

  function automatic logic [7:0] model_crc_bytes(input logic [7:0] bytes[], input int count);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int byte_index = 0; byte_index < count; byte_index++) begin
      for (int index = BYTE_BITS - 1; index >= 0; index--) begin
        crc = model_crc_bit(crc, bytes[byte_index][index]);
      end
    end
    return crc;
  endfunction

  // CRC over the first num_bits MOSI bits of the frame
  function automatic logic [7:0] frame_crc(input int inst, input int num_bits);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int index = 0; index < num_bits; index++) crc = model_crc_bit(crc, frame_bit[inst][index]);
    return crc;
  endfunction

  // A CRC read frame: D0 goes out during LEN as without CRC; with a legal LEN the slave then sends
  // D1 .. D(LEN-1), the CRC over CMD and the bytes it returned, and 0x00 after it
  task automatic check_read_bits_crc(input int inst);
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] expected;
    logic [DATA_W-1:0] expected_late;
    logic [DATA_W-1:0] got;
    logic [7:0] crc;
    int bits;
    int checked_bytes;
    int len;
    bits = frame_bits_count[inst];
    for (int index = 0; (index < BYTE_BITS) && (index < bits); index++) begin
      if (pin_miso[inst][index] !== 1'b0) begin
        report_error(
            $sformatf(
            "dut %0d: CRC read, MISO %b in command bit %0d", inst, pin_miso[inst][index], index));
      end
    end
    len = (bits >= 2 * BYTE_BITS) ? int'(frame_byte(inst, 1)) : 0;
    if ((len >= 1) && (len <= DUT_MAX_BYTES[inst]))
      checked_bytes = (bits + BYTE_BITS - 1) / BYTE_BITS - 1;
    else checked_bytes = (bits > BYTE_BITS) ? 1 : 0;
    crc = model_crc_bit(8'hFF, frame_bit[inst][0]);
    for (int index = 1; index < BYTE_BITS; index++)
      crc = model_crc_bit(crc, frame_bit[inst][index]);
    for (int byte_index = 0; byte_index < checked_bytes; byte_index++) begin
      addr = frame_addr(inst) + ADDR_W'(byte_index);
      if ((byte_index < len) || (len < 1) || (len > DUT_MAX_BYTES[inst])) begin
        if (in_snapshot_range(addr)) begin
          expected = snapshot_value[inst][addr-ADDR_SNAPSHOT_FIRST];
          expected_late = expected;
        end else begin
          expected = fetch_early[inst][byte_index];
          expected_late = fetch_late[inst][byte_index];
        end
      end else if (byte_index == len) begin
        expected = crc;
        expected_late = crc;
      end else begin
        expected = 8'h00;
        expected_late = 8'h00;
      end
      got = '0;
      for (int index = 0; index < BYTE_BITS; index++) begin
        got[BYTE_BITS-1-index] = pin_miso[inst][BYTE_BITS*(byte_index+1)+index];
      end
      // The CRC covers the bytes as returned; either legal fetch value is one of them
      if (byte_index < len) begin
        for (int index = BYTE_BITS - 1; index >= 0; index--) crc = model_crc_bit(crc, got[index]);
      end
      for (int index = 0; index < BYTE_BITS; index++) begin
        if (BYTE_BITS * (byte_index + 1) + index >= bits) begin
          got[BYTE_BITS-1-index] = 1'b0;
          expected[BYTE_BITS-1-index] = 1'b0;
          expected_late[BYTE_BITS-1-index] = 1'b0;
        end
      end
      cases++;
      if ((got !== expected) && (got !== expected_late)) begin
        report_error($sformatf(
                     "dut %0d: CRC read 0x%h LEN %0d MISO byte %0d gives 0x%h expected 0x%h%s",
                     inst,
                     frame_addr(
                         inst
                     ),
                     len,
                     byte_index + 1,
                     got,
                     expected,
                     (expected != expected_late) ? $sformatf(
                         " or 0x%h", expected_late
                     ) : ""
                     ));
      end
    end
  endtask

  // Drop rules with CRC on, in the order of the specification; a write frame is CMD, LEN,
  // D0 .. D(LEN-1), CRC
  task automatic close_frame_crc(input int inst);
    int bits;
    int frame_bytes;
    int len;
    bit is_write;
    bits = frame_bits_count[inst];
    frame_bytes = bits / BYTE_BITS;
    is_write = (bits > 0) && frame_bit[inst][0];
    len = (frame_bytes >= 2) ? int'(frame_byte(inst, 1)) : 0;
    cases++;
    if (pin_rises != bits) begin
      report_error(
          $sformatf(
          "dut %0d: the synchronized SCLK shows %0d rises, the pin %0d", inst, bits, pin_rises));
    end
    busy_open_until[inst] = clock_count + 1;
    busy_open_high[inst]  = 1'b0;
    if ((bits % BYTE_BITS != 0) || (frame_bytes < 2)) begin
      drop_due[inst] = clock_count + 1;
      if (inst == DUT_FULL) crc_frames_dropped++;
    end else if (is_write) begin
      if (frame_crc(inst, bits) != 8'h00) begin
        crc_error_due[inst] = clock_count + 1;
        if (inst == DUT_FULL) crc_frames_error++;
      end else if ((len < 1) || (len > DUT_MAX_BYTES[inst]) || (frame_bytes - 1 != len + 2)) begin
        drop_due[inst] = clock_count + 1;
        if (inst == DUT_FULL) crc_frames_dropped++;
      end else begin
        apply_due[inst]   = clock_count + 1;
        apply_addr[inst]  = frame_addr(inst);
        apply_count[inst] = len;
        apply_data[inst]  = '0;
        for (int byte_index = 0; byte_index < len; byte_index++) begin
          apply_data[inst][BYTE_BITS*byte_index+:BYTE_BITS] = frame_byte(inst, byte_index + 2);
        end
        busy_open_high[inst] = 1'b1;
        if (inst == DUT_FULL) crc_frames_applied++;
      end
    end else begin
      if ((len < 1) || (len > DUT_MAX_BYTES[inst]) || (frame_bytes - 1 != len + 1)) begin
        drop_due[inst] = clock_count + 1;
        if (inst == DUT_FULL) crc_frames_dropped++;
      end else if (inst == DUT_FULL) crc_frames_read++;
    end
    if ((bits >= BYTE_BITS) && !is_write) begin
      if (snapshot_strobes[inst] != 1) begin
        report_error(
            $sformatf(
            "dut %0d: %0d snapshot strobes in a CRC read frame", inst, snapshot_strobes[inst]));
      end
      if (!pin_frame_disturbed) check_read_bits_crc(inst);
    end
    frames_closed[inst]++;
    in_frame[inst] = 1'b0;
  endtask

  task automatic close_frame(input int inst);
    int bits;
    int data_bytes;
    bit is_write;
    bit dropped;
    if (frame_crc_mode[inst]) begin
      close_frame_crc(inst);
      return;
    end
    bits = frame_bits_count[inst];
    data_bytes = bits / BYTE_BITS - 1;
    is_write = (bits > 0) && frame_bit[inst][0];
    dropped = (bits % BYTE_BITS != 0) || (data_bytes < 1) || (data_bytes > DUT_MAX_BYTES[inst]);
    cases++;
    if (pin_rises != bits) begin
      report_error(
          $sformatf(
          "dut %0d: the synchronized SCLK shows %0d rises, the pin %0d", inst, bits, pin_rises));
    end
    if (dropped) begin
      drop_due[inst] = clock_count + 1;
      if (inst == DUT_FULL) frames_dropped++;
    end else if (is_write) begin
      apply_due[inst]   = clock_count + 1;
      apply_addr[inst]  = frame_addr(inst);
      apply_count[inst] = data_bytes;
      apply_data[inst]  = '0;
      for (int byte_index = 0; byte_index < data_bytes; byte_index++) begin
        apply_data[inst][BYTE_BITS*byte_index+:BYTE_BITS] = frame_byte(inst, byte_index + 1);
      end
      if (inst == DUT_FULL) frames_applied++;
    end
    busy_open_until[inst] = clock_count + 1;
    busy_open_high[inst]  = !dropped && is_write;
    if ((bits >= BYTE_BITS) && !is_write) begin
      if (inst == DUT_FULL) frames_read++;
      if (snapshot_strobes[inst] != 1) begin
        report_error($sformatf(
                     "dut %0d: %0d snapshot strobes in a read frame", inst, snapshot_strobes[inst]
                     ));
      end
      if (!pin_frame_disturbed) check_read_bits(inst);
    end
    frames_closed[inst]++;
    in_frame[inst] = 1'b0;
  endtask

  task automatic check_strobes(input int inst);
    int expected_busy;
    cases++;
    if (wr_apply[inst] === 1'b1) dut_applies[inst]++;
    if (drop[inst] === 1'b1) dut_drops[inst]++;
    if (crc_error[inst] === 1'b1) dut_crc_errors[inst]++;
    if (wr_apply[inst] !== (apply_due[inst] == clock_count)) begin
      report_error(
          $sformatf(
          "dut %0d: o_wr_apply %b expected %b", inst, wr_apply[inst], apply_due[inst] == clock_count
          ));
    end else if (apply_due[inst] == clock_count) begin
      if ((wr_addr[inst] !== apply_addr[inst]) || (int'(wr_count[inst]) != apply_count[inst])) begin
        report_error($sformatf(
                     "dut %0d: write to 0x%h of %0d bytes expected 0x%h of %0d",
                     inst,
                     wr_addr[inst],
                     wr_count[inst],
                     apply_addr[inst],
                     apply_count[inst]
                     ));
      end
      for (int byte_index = 0; byte_index < apply_count[inst]; byte_index++) begin
        if (wr_data[inst][BYTE_BITS*byte_index+:BYTE_BITS]
            !== apply_data[inst][BYTE_BITS*byte_index+:BYTE_BITS]) begin
          report_error($sformatf(
                       "dut %0d: write byte %0d is 0x%h expected 0x%h",
                       inst,
                       byte_index,
                       wr_data[inst][BYTE_BITS*byte_index+:BYTE_BITS],
                       apply_data[inst][BYTE_BITS*byte_index+:BYTE_BITS]
                       ));
        end
      end
    end
    if (drop[inst] !== (drop_due[inst] == clock_count)) begin
      report_error($sformatf(
                   "dut %0d: o_drop %b expected %b", inst, drop[inst], drop_due[inst] == clock_count
                   ));
    end
    if (crc_error[inst] !== (crc_error_due[inst] == clock_count)) begin
      report_error($sformatf(
                   "dut %0d: o_crc_error %b expected %b",
                   inst,
                   crc_error[inst],
                   crc_error_due[inst] == clock_count
                   ));
    end
    // One snapshot per read frame, in the clock the command byte completes or the next
    if (rd_snapshot[inst] === 1'b1) begin
      if ((snapshot_window_first[inst] < 0) || (clock_count < snapshot_window_first[inst])
          || (clock_count > snapshot_window_first[inst] + 1)) begin
        report_error($sformatf("dut %0d: o_rd_snapshot outside the command byte's end", inst));
      end
      snapshot_strobes[inst]++;
    end else if (rd_snapshot[inst] !== 1'b0) begin
      report_error($sformatf("dut %0d: o_rd_snapshot unknown", inst));
    end
    if ((snapshot_window_first[inst] >= 0) && (clock_count == snapshot_window_first[inst] + 1)
        && (snapshot_strobes[inst] == 0)) begin
      report_error($sformatf("dut %0d: no o_rd_snapshot when the read command completed", inst));
    end
    // Busy: the whole frame, and through the apply clock of a write
    if (ignore_frame[inst]) expected_busy = BUSY_OPEN;
    else if (in_frame[inst]) expected_busy = BUSY_HIGH;
    else if (clock_count <= busy_open_until[inst]) begin
      expected_busy = busy_open_high[inst] ? BUSY_HIGH : BUSY_OPEN;
    end else expected_busy = BUSY_LOW;
    if ((expected_busy != BUSY_OPEN) && (busy[inst] !== (expected_busy == BUSY_HIGH))) begin
      report_error($sformatf(
                   "dut %0d: o_busy %b expected %0d", inst, busy[inst], expected_busy == BUSY_HIGH
                   ));
    end
    // Output enable: the synchronized CS_n inverted, one flop later
    if (miso_oe[inst] !== !prev_cs_n) begin
      report_error($sformatf(
                   "dut %0d: o_miso_oe %b with synchronized CS_n %b in the clock before",
                   inst,
                   miso_oe[inst],
                   prev_cs_n
                   ));
    end
    if ((miso_oe[inst] !== 1'b1) && (miso[inst] !== 1'b0)) begin
      report_error($sformatf("dut %0d: o_miso %b with the output disabled", inst, miso[inst]));
    end
  endtask

  task automatic reset_clock(input int inst);
    cases++;
    if ((wr_apply[inst] !== 1'b0) || (drop[inst] !== 1'b0) || (rd_snapshot[inst] !== 1'b0)
        || (miso[inst] !== 1'b0) || (miso_oe[inst] !== 1'b0) || (busy[inst] !== 1'b0)) begin
      report_error($sformatf(
                   "dut %0d: outputs in reset %b%b%b%b%b%b",
                   inst,
                   wr_apply[inst],
                   drop[inst],
                   rd_snapshot[inst],
                   miso[inst],
                   miso_oe[inst],
                   busy[inst]
                   ));
    end
    in_frame[inst] = 1'b0;
    ignore_frame[inst] = 1'b1;
    apply_due[inst] = -1;
    drop_due[inst] = -1;
    crc_error_due[inst] = -1;
    snapshot_window_first[inst] = -1;
    busy_open_until[inst] = -1;
    if (crc_error[inst] !== 1'b0) begin
      report_error($sformatf("dut %0d: o_crc_error %b in reset", inst, crc_error[inst]));
    end
  endtask

  task automatic model_clock();
    bit cs_fall;
    bit cs_rise;
    bit sclk_rise;
    cs_fall   = prev_cs_n && !cs_n_sync;
    cs_rise   = !prev_cs_n && cs_n_sync;
    sclk_rise = !prev_sclk && sclk_sync;
    for (int inst = 0; inst < NUM_DUTS; inst++) begin
      if (fetch_late_byte[inst] >= 0) begin
        fetch_late[inst][fetch_late_byte[inst]] =
            live_value[frame_addr(inst)+ADDR_W'(fetch_late_byte[inst])];
        fetch_late_byte[inst] = -1;
      end
      if (!prev_rst_n) begin
        reset_clock(inst);
        continue;
      end
      // After reset the synchronizer shows its reset level for one clock; from then on it
      // shows the pin, and a high CS_n ends the ignored frame
      if (ignore_frame[inst]) begin
        if (cs_n_sync && (clocks_since_reset >= 1)) ignore_frame[inst] = 1'b0;
      end else begin
        if (cs_fall) begin
          in_frame[inst] = 1'b1;
          frame_crc_mode[inst] = crc_enable;
          frame_bits_count[inst] = 0;
          snapshot_strobes[inst] = 0;
          snapshot_window_first[inst] = -1;
        end
        if (in_frame[inst] && !cs_n_sync && sclk_rise) begin
          if (frame_bits_count[inst] < FRAME_MAX_BITS) begin
            frame_bit[inst][frame_bits_count[inst]]  = mosi_sync;
            rise_clock[inst][frame_bits_count[inst]] = clock_count;
          end
          frame_bits_count[inst]++;
          if ((frame_bits_count[inst] == BYTE_BITS) && !frame_bit[inst][0]) begin
            snapshot_window_first[inst] = clock_count;
          end
          // A byte of a read frame is fetched as the previous byte's last bit is sampled
          if (!frame_bit[inst][0] && (frame_bits_count[inst] % BYTE_BITS == 0)
              && (frame_bits_count[inst] / BYTE_BITS <= MAX_FRAME_BYTES)) begin
            fetch_late_byte[inst] = frame_bits_count[inst] / BYTE_BITS - 1;
            fetch_early[inst][fetch_late_byte[inst]] =
                live_value[frame_addr(inst)+ADDR_W'(fetch_late_byte[inst])];
          end
        end
      end
      if (!ignore_frame[inst] && in_frame[inst] && cs_rise) close_frame(inst);
      check_strobes(inst);
      if (!in_frame[inst] && (clock_count > snapshot_window_first[inst] + 1)) begin
        snapshot_window_first[inst] = -1;
      end
    end
  endtask

  // Live register changes: the counter range moves often, the rest now and then, one byte
  // never twice within a few clocks
  task automatic change_live_values();
    int addr;
    if (!live_changes_on) return;
    if ($urandom_range(0, PER_MILLE - 1) < 300) begin
      addr = int'($urandom_range(ADDR_SNAPSHOT_FIRST, ADDR_SNAPSHOT_LAST));
      live_value[addr] = DATA_W'($urandom);
      live_change_clock[addr] = clock_count;
    end
    if ($urandom_range(0, PER_MILLE - 1) < 150) begin
      addr = int'($urandom_range(0, NUM_ADDRS - 1));
      if (!in_snapshot_range(
              ADDR_W'(addr)
          ) && (clock_count - live_change_clock[addr] >= LIVE_MIN_SPACING_CLOCKS)) begin
        live_value[addr] = DATA_W'($urandom);
        live_change_clock[addr] = clock_count;
      end
    end
  endtask

  // The model runs in the middle of each clock, where every flop and synchronizer is settled
  initial begin
    clk = 1'b0;
    #(CLOCK_OFFSET_NS);
    forever #(HALF_PERIOD_NS) clk = !clk;
  end

  always @(posedge clk) prev_rst_n <= rst_n;

  always @(negedge clk) begin
    clock_count++;
    change_live_values();
    model_clock();
    if (!prev_rst_n) clocks_since_reset = 0;
    else clocks_since_reset++;
    prev_cs_n = cs_n_sync;
    prev_sclk = sclk_sync;
  end

  // Pin-level monitor: MISO as the master samples it, and its set-up and hold
  always @(negedge cs_n_pin) begin
    pin_rises = 0;
    pin_frame_start = $realtime;
    pin_last_rise = $realtime;
    pin_frame_disturbed = !rst_n;
  end

  always @(negedge rst_n) pin_frame_disturbed = 1'b1;

  always @(posedge sclk_pin) begin
    if (!cs_n_pin) begin
      for (int inst = 0; inst < NUM_DUTS; inst++) begin
        if (pin_rises < FRAME_MAX_BITS) pin_miso[inst][pin_rises] = miso[inst];
        if (!pin_frame_disturbed && (miso_change_time[inst] > pin_frame_start)
            && ($realtime - miso_change_time[inst] < MISO_SETUP_NS)) begin
          report_error($sformatf(
                       "dut %0d: MISO changed %0.1f ns before the SCLK rise",
                       inst,
                       $realtime - miso_change_time[inst]
                       ));
        end
      end
      pin_rises++;
      pin_last_rise = $realtime;
    end
  end

  for (genvar inst = 0; inst < NUM_DUTS; inst++) begin : g_miso_monitor
    logic miso_seen;
    assign miso_seen = miso[inst];
    always @(miso_seen) begin
      miso_change_time[inst] = $realtime;
      if (!cs_n_pin && !pin_frame_disturbed && (pin_rises > 0)
          && ($realtime - pin_last_rise < MISO_HOLD_NS)) begin
        report_error(
            $sformatf(
            "dut %0d: MISO changed %0.1f ns after the SCLK rise", inst, $realtime - pin_last_rise));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  task automatic wait_clocks(input int count);
    #(count * CLOCK_PERIOD_NS);
  endtask

  task automatic frame(input logic [FRAME_MAX_BITS-1:0] mosi_bits, input int num_bits);
    logic [FRAME_MAX_BITS-1:0] miso_bits;
    u_master.frame_bits(mosi_bits, num_bits, miso_bits);
  endtask

  function automatic logic [FRAME_MAX_BITS-1:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [FRAME_MAX_BITS-1:0] command_bits(input bit is_write,
                                                             input logic [ADDR_W-1:0] addr);
    logic [FRAME_MAX_BITS-1:0] bits;
    bits = random_bits();
    bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {is_write, addr};
    return bits;
  endfunction

  task automatic set_speed(input int half_period_ns, input int gap_ns, input int jitter_ns);
    u_master.set_half_period_ns(half_period_ns);
    u_master.set_gap_ns(gap_ns);
    u_master.set_jitter_ns(jitter_ns);
  endtask

  task automatic test_basic_writes_reads();
    logic [63:0] data;
    for (int count = 1; count <= SPI_MAX_BYTES_LIMIT; count++) begin
      u_master.write_regs(ADDR_W'($urandom_range(0, NUM_ADDRS - 1)), count, {$urandom, $urandom});
      u_master.write_regs(ADDR_W'(NUM_ADDRS - 1 - count / 2), count, {$urandom, $urandom});
      u_master.read_regs(ADDR_W'($urandom_range(0, NUM_ADDRS - 1)), count, data);
      u_master.read_regs(ADDR_W'(NUM_ADDRS - 1 - count / 2), count, data);
      u_master.read_regs(ADDR_W'(ADDR_SNAPSHOT_FIRST + count - 1), count, data);
    end
  endtask

  task automatic test_every_address();
    logic [63:0] data;
    for (int addr = 0; addr < NUM_ADDRS; addr++) begin
      u_master.write_regs(ADDR_W'(addr), 1, {$urandom, $urandom});
      u_master.read_regs(ADDR_W'(addr), 1, data);
    end
  endtask

  // Every length from empty to one byte over the longest legal frame, write and read commands
  task automatic test_every_length();
    for (int num_bits = 0; num_bits <= LONGEST_CHECKED_BITS; num_bits++) begin
      frame(command_bits(1'b1, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
      frame(command_bits(1'b0, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
    end
    for (int num_bits = LONGEST_CHECKED_BITS; num_bits <= FRAME_MAX_BITS; num_bits += 8) begin
      frame(command_bits(1'b1, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
      frame(command_bits(1'b0, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
    end
    repeat (4) frame('0, 0);
  endtask

  task automatic random_frame();
    int num_bits;
    case ($urandom_range(
        0, 9
    ))
      0: num_bits = int'($urandom_range(0, LONGEST_CHECKED_BITS));
      1: num_bits = int'($urandom_range(0, FRAME_MAX_BITS));
      2: num_bits = 0;
      default: num_bits = BYTE_BITS * int'($urandom_range(2, SPI_MAX_BYTES_LIMIT + 1));
    endcase
    frame(command_bits($urandom_range(0, 1), ADDR_W'(random_address())), num_bits);
  endtask

  function automatic int random_address();
    case ($urandom_range(
        0, 3
    ))
      0: return int'($urandom_range(ADDR_SNAPSHOT_FIRST - 4, ADDR_SNAPSHOT_LAST));
      1: return int'($urandom_range(NUM_ADDRS - 8, NUM_ADDRS - 1));
      default: return int'($urandom_range(0, NUM_ADDRS - 1));
    endcase
  endfunction

  // Minimum timing everywhere: 5 MHz, CS_n set-up, hold and high time of 4 clocks
  task automatic test_back_to_back();
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 0);
    repeat (RANDOM_FRAMES / 2) random_frame();
  endtask

  task automatic test_speeds();
    int half_periods[6] = '{100, 125, 250, 600, 1500, 5000};
    foreach (half_periods[index]) begin
      set_speed(half_periods[index], MIN_GAP_NS + int'($urandom_range(0, 200)), 0);
      repeat ((half_periods[index] > 1000) ? 6 : 40) random_frame();
      set_speed(half_periods[index], MIN_GAP_NS, half_periods[index]);
      repeat ((half_periods[index] > 1000) ? 4 : 40) random_frame();
    end
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 333);
    repeat (RANDOM_FRAMES / 2) random_frame();
  endtask

  // Reset while a frame is on the port: what is left of it is ignored until CS_n has been high
  task automatic test_reset_mid_frame();
    int num_bits;
    int half_period_ns;
    int frame_clocks;
    int reset_at;
    int reset_clocks;
    int closed_before;
    for (int trial = 0; trial < 60; trial++) begin
      half_period_ns = MIN_HALF_PERIOD_NS + int'($urandom_range(0, 100));
      set_speed(half_period_ns, MIN_GAP_NS, 0);
      num_bits = BYTE_BITS * int'($urandom_range(2, SPI_MAX_BYTES_LIMIT + 1));
      // Reset applied and released while CS_n is low, clear of its edges
      frame_clocks = (num_bits * 2 * half_period_ns + MIN_GAP_NS) / int'(CLOCK_PERIOD_NS);
      reset_clocks = int'($urandom_range(1, 3));
      reset_at = int'($urandom_range(8, frame_clocks - reset_clocks - 8));
      frames_reset++;
      fork
        frame(command_bits($urandom_range(0, 1), ADDR_W'(random_address())), num_bits);
        begin
          wait_clocks(reset_at);
          rst_n = 1'b0;
          wait_clocks(reset_clocks);
          rst_n = 1'b1;
        end
      join
      closed_before = frames_closed[DUT_FULL];
      // The next frames are served normally
      random_frame();
      random_frame();
      if (frames_closed[DUT_FULL] < closed_before + 2) begin
        report_error("frames after a reset in the middle of a frame were not served");
      end
    end
    // Reset between frames, released with CS_n high
    for (int trial = 0; trial < 10; trial++) begin
      rst_n = 1'b0;
      wait_clocks(int'($urandom_range(1, 3)));
      rst_n = 1'b1;
      wait_clocks(int'($urandom_range(4, 10)));
      random_frame();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // CRC-8 frames
  // ---------------------------------------------------------------------------------------------
  // The bench's, the master's and the package's CRC against the vectors of the independent model
  task automatic test_crc_vectors();
    int file;
    int count;
    int num_vectors;
    int num_bytes;
    int value;
    string header;
    logic [7:0] bytes[];
    logic [7:0] expected;
    logic [7:0] master_crc;
    logic [7:0] package_crc;
    file = $fopen(CRC_VECTORS, "r");
    if (file == 0) begin
      report_error($sformatf("cannot open %s", CRC_VECTORS));
      return;
    end
    count = $fgets(header, file);
    if ((count == 0) || (header.substr(0, 0) != "#")) report_error("CRC vectors: no header line");
    if ($fscanf(file, " vectors %d", num_vectors) != 1) begin
      report_error("CRC vectors: no vector count");
      $fclose(file);
      return;
    end
    for (int vector = 0; vector < num_vectors; vector++) begin
      if (($fscanf(
              file, " %d", num_bytes
          ) != 1) || (num_bytes < 0) || (num_bytes > CRC_VECTOR_MAX_BYTES)) begin
        report_error($sformatf("CRC vectors: unparsed length in vector %0d", vector));
        break;
      end
      bytes = new[num_bytes];
      master_crc = u_master.CRC8_INIT;
      package_crc = SPI_CRC_INIT;
      for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
        if ($fscanf(file, " %h", value) != 1) report_error("CRC vectors: unparsed byte");
        bytes[byte_index] = 8'(value);
        master_crc = u_master.crc8_byte(master_crc, bytes[byte_index]);
        package_crc = spi_crc_byte(package_crc, bytes[byte_index]);
      end
      if ($fscanf(file, " %h", value) != 1) report_error("CRC vectors: unparsed CRC");
      expected = 8'(value);
      cases++;
      crc_vectors_checked++;
      if ((model_crc_bytes(
              bytes, num_bytes
          ) !== expected) || (master_crc !== expected) || (package_crc !== expected)) begin
        report_error($sformatf(
                     "CRC vector %0d: bench 0x%h master 0x%h package 0x%h expected 0x%h",
                     vector,
                     model_crc_bytes(
                         bytes, num_bytes
                     ),
                     master_crc,
                     package_crc,
                     expected
                     ));
      end
    end
    if (crc_vectors_checked != num_vectors) report_error("CRC vectors: file ended early");
    read_frame_vectors(file);
    $fclose(file);
  endtask

  // The frame list after the CRC vectors: verdict, byte count, the bytes
  task automatic read_frame_vectors(input int file);
    int num_frames;
    int num_bytes;
    int value;
    string verdict;
    logic [FRAME_MAX_BITS-1:0] bits;
    if ($fscanf(file, " frames %d", num_frames) != 1) begin
      report_error("CRC vectors: no frame count");
      return;
    end
    for (int frame_index = 0; frame_index < num_frames; frame_index++) begin
      if (($fscanf(
              file, " %s %d", verdict, num_bytes
          ) != 2) || (num_bytes < 0) || (num_bytes > MAX_FRAME_BYTES)) begin
        report_error($sformatf("CRC vectors: unparsed frame %0d", frame_index));
        return;
      end
      if ((verdict != "apply") && (verdict != "crc_error") && (verdict != "drop")
          && (verdict != "read")) begin
        report_error($sformatf("CRC vectors: unknown verdict %s in frame %0d", verdict, frame_index
                     ));
        return;
      end
      bits = '0;
      for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
        if ($fscanf(file, " %h", value) != 1) begin
          report_error($sformatf("CRC vectors: unparsed byte in frame %0d", frame_index));
          return;
        end
        bits[FRAME_MAX_BITS-1-BYTE_BITS*byte_index-:BYTE_BITS] = 8'(value);
      end
      vector_frame_bits.push_back(bits);
      vector_frame_bytes.push_back(num_bytes);
      vector_frame_verdict.push_back(verdict);
    end
    if (vector_frame_bits.size() == 0) report_error("CRC vectors: empty frame list");
  endtask

  // What the full slave's strobes showed for the frame just closed, in the model's words
  function automatic string dut_outcome(input int applies, input int drops, input int crc_errors);
    if ((applies + drops + crc_errors) > 1) return "several";
    if (applies == 1) return "apply";
    if (drops == 1) return "drop";
    if (crc_errors == 1) return "crc_error";
    return "read";
  endfunction

  // Each frame of the independent model's list, sent whole with CRC on: the full slave's outcome
  // must be the model's verdict (the bench's model checks both slaves clock by clock as well)
  task automatic test_crc_frame_vectors();
    int applies;
    int drops;
    int crc_errors;
    string seen;
    foreach (vector_frame_bits[index]) begin
      applies = dut_applies[DUT_FULL];
      drops = dut_drops[DUT_FULL];
      crc_errors = dut_crc_errors[DUT_FULL];
      frame(vector_frame_bits[index], BYTE_BITS * vector_frame_bytes[index]);
      wait_clocks(3);
      seen = dut_outcome(
          dut_applies[DUT_FULL] - applies,
          dut_drops[DUT_FULL] - drops,
          dut_crc_errors[DUT_FULL] - crc_errors
      );
      cases++;
      crc_frame_vectors_checked++;
      if (seen != vector_frame_verdict[index]) begin
        report_error($sformatf(
                     "CRC frame vector %0d of %0d bytes: the slave shows %s, the model %s",
                     index,
                     vector_frame_bytes[index],
                     seen,
                     vector_frame_verdict[index]
                     ));
      end
    end
  endtask

  // Changes the mode between frames, clear of any frame start
  task automatic set_crc_mode(input bit enable);
    wait_clocks(2);
    crc_enable = enable;
    wait_clocks(2);
  endtask

  function automatic logic [63:0] random_data();
    return {$urandom, $urandom};
  endfunction

  // Frame bits of a CRC write: CMD, the LEN byte, num_bytes data bytes and the CRC over all of
  // them; LEN is given apart so that it can disagree with the byte count
  function automatic logic [FRAME_MAX_BITS-1:0] crc_write_bits(
      input logic [ADDR_W-1:0] addr, input logic [7:0] len_field, input int num_bytes,
      input logic [8*MAX_FRAME_BYTES-1:0] data);
    logic [FRAME_MAX_BITS-1:0] bits;
    logic [7:0] crc;
    bits = random_bits();
    bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {1'b1, addr};
    bits[FRAME_MAX_BITS-1-BYTE_BITS-:BYTE_BITS] = len_field;
    crc = u_master.crc8_byte(u_master.crc8_byte(8'hFF, {1'b1, addr}), len_field);
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      bits[FRAME_MAX_BITS-1-BYTE_BITS*(byte_index+2)-:BYTE_BITS] =
          data[BYTE_BITS*byte_index+:BYTE_BITS];
      crc = u_master.crc8_byte(crc, data[BYTE_BITS*byte_index+:BYTE_BITS]);
    end
    bits[FRAME_MAX_BITS-1-BYTE_BITS*(num_bytes+2)-:BYTE_BITS] = crc;
    return bits;
  endfunction

  // CRC over the first num_bytes bytes of a frame's bits
  function automatic logic [7:0] bits_crc(input logic [FRAME_MAX_BITS-1:0] bits,
                                          input int num_bytes);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int index = 0; index < BYTE_BITS * num_bytes; index++) begin
      crc = model_crc_bit(crc, bits[FRAME_MAX_BITS-1-index]);
    end
    return crc;
  endfunction

  task automatic crc_read(input int len, input int bytes_after_cmd, input logic [7:0] len_field);
    logic [63:0] data;
    logic [7:0] crc_byte;
    bit crc_ok;
    u_master.read_frame_crc(ADDR_W'(random_address()), len_field, bytes_after_cmd, data, crc_byte,
                            crc_ok);
    // A legal read of the full slave in CRC mode returns a CRC that the master checks too
    cases++;
    if ((len >= 1) && (bytes_after_cmd == len + 1) && frame_crc_mode[DUT_FULL]
        && !pin_frame_disturbed && !crc_ok) begin
      report_error($sformatf("CRC read of LEN %0d: the master's CRC check failed", len));
    end
  endtask

  task automatic random_crc_frame();
    int num_bytes;
    int len;
    int applied_before;
    num_bytes = int'($urandom_range(1, SPI_MAX_BYTES_LIMIT));
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: u_master.write_regs_crc(ADDR_W'(random_address()), num_bytes, random_data());
      3: begin
        applied_before = crc_frames_applied;
        crc_flips_injected++;
        u_master.write_frame_crc(ADDR_W'(random_address()), num_bytes, random_data(),
                                 int'($urandom_range(0, BYTE_BITS * (num_bytes + 3) - 1)), -1);
        wait_clocks(3);
        crc_flips_applied += crc_frames_applied - applied_before;
      end
      4:
      u_master.write_frame_crc(ADDR_W'(random_address()), num_bytes, random_data(), -1,
                               int'($urandom_range(0, num_bytes + 2)));
      5, 6: begin
        len = int'($urandom_range(1, SPI_MAX_BYTES_LIMIT));
        crc_read(len, len + 1, 8'(len));
      end
      7: begin
        len = int'($urandom_range(0, 12));
        crc_read(0, int'($urandom_range(1, MAX_FRAME_BYTES - 1)), 8'(len));
      end
      8: frame(random_bits(), int'($urandom_range(0, FRAME_MAX_BITS)));
      default:
      frame(command_bits($urandom_range(0, 1), ADDR_W'(random_address())),
            BYTE_BITS * int'($urandom_range(1, MAX_FRAME_BYTES)));
    endcase
  endtask

  // Every cut of random CRC write frames at a byte boundary before the CRC byte, in every other
  // frame built so that the last byte kept is the CRC of the bytes before it (the short frame
  // passes the CRC check alone): neither slave may apply any of them
  task automatic test_crc_truncations();
    logic [ADDR_W-1:0] addr;
    logic [8*MAX_FRAME_BYTES-1:0] data;
    logic [FRAME_MAX_BITS-1:0] bits;
    int num_bytes;
    int applies_before;
    int passed;
    bit matching;
    for (int trial = 0; trial < CRC_TRUNCATION_FRAMES; trial++) begin
      num_bytes = int'($urandom_range(1, SPI_MAX_BYTES_LIMIT));
      for (int kept = 0; kept < num_bytes + 3; kept++) begin
        addr = ADDR_W'(random_address());
        data = {random_data(), random_data()};
        matching = (trial % 2 == 1) && (kept >= 2);
        applies_before = dut_applies[DUT_FULL] + dut_applies[DUT_SMALL];
        if (matching) begin
          bits = crc_write_bits(addr, 8'(num_bytes), num_bytes, data);
          bits[FRAME_MAX_BITS-1-BYTE_BITS*(kept-1)-:BYTE_BITS] = bits_crc(bits, kept - 1);
          frame(bits, BYTE_BITS * kept);
        end else begin
          u_master.write_frame_crc(addr, num_bytes, data[63:0], -1, kept);
        end
        wait_clocks(3);
        passed = dut_applies[DUT_FULL] + dut_applies[DUT_SMALL] - applies_before;
        crc_truncations_sent++;
        crc_truncations_applied += passed;
        if (matching) crc_truncations_matching++;
        if (matching && (kept == num_bytes + 2)) crc_matching_cuts_applied += passed;
        cases++;
        if (passed != 0) begin
          report_error($sformatf(
                       "a CRC write of LEN %0d cut to %0d bytes%s was applied",
                       num_bytes,
                       kept,
                       matching ? " after a byte equal to the CRC before it" : ""
                       ));
        end
      end
    end
  endtask

  task automatic test_crc_frames();
    logic [8*MAX_FRAME_BYTES-1:0] data;
    logic [FRAME_MAX_BITS-1:0] bits;
    logic [7:0] illegal_lens[5] = '{8'd0, 8'd9, 8'd15, 8'd128, 8'd255};
    logic [7:0] snapshot_crc;
    int applied_before;
    int dropped_before;
    bit snapshot_crc_ok;
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 0);
    set_crc_mode(1'b1);
    // Good frames of every data byte count; the small slave drops those above its limit
    for (int num_bytes = 1; num_bytes <= SPI_MAX_BYTES_LIMIT; num_bytes++) begin
      u_master.write_regs_crc(ADDR_W'($urandom_range(0, NUM_ADDRS - 1)), num_bytes, random_data());
      u_master.write_regs_crc(ADDR_W'(NUM_ADDRS - 1 - num_bytes / 2), num_bytes, random_data());
    end
    // A single-bit error anywhere in the frame never reaches the registers
    for (int num_bytes = 1; num_bytes <= SPI_MAX_BYTES_LIMIT; num_bytes++) begin
      for (int flip_bit = 0; flip_bit < BYTE_BITS * (num_bytes + 3); flip_bit++) begin
        applied_before = crc_frames_applied;
        crc_flips_injected++;
        u_master.write_frame_crc(ADDR_W'(random_address()), num_bytes, random_data(), flip_bit, -1);
        wait_clocks(3);
        crc_flips_applied += crc_frames_applied - applied_before;
      end
    end
    // Cut at every byte boundary before the end, and in the middle of a byte
    for (int num_bytes = 1; num_bytes <= SPI_MAX_BYTES_LIMIT; num_bytes++) begin
      for (int sent_bytes = 0; sent_bytes <= num_bytes + 2; sent_bytes++) begin
        u_master.write_frame_crc(ADDR_W'(random_address()), num_bytes, random_data(), -1,
                                 sent_bytes);
      end
      data = {random_data(), random_data()};
      bits = crc_write_bits(ADDR_W'(random_address()), 8'(num_bytes), num_bytes, data);
      frame(bits, BYTE_BITS * (num_bytes + 3) - int'($urandom_range(1, BYTE_BITS - 1)));
      frame(bits, BYTE_BITS * (num_bytes + 3) + int'($urandom_range(1, BYTE_BITS - 1)));
    end
    test_crc_truncations();
    test_crc_frame_vectors();
    // Good CRC, LEN outside 1 .. MAX_BYTES with the byte count that LEN asks for: dropped (the
    // small slave drops LEN 4 .. 8 as well)
    for (int len = 0; len <= MAX_FRAME_BYTES - 3; len++) begin
      if ((len >= 1) && (len <= DUT_MAX_BYTES[DUT_SMALL])) continue;
      data = {random_data(), random_data()};
      frame(crc_write_bits(ADDR_W'(random_address()), 8'(len), len, data), BYTE_BITS * (len + 3));
    end
    // Good CRC, legal LEN, a byte count other than LEN + 2 after CMD: dropped
    for (int len = 1; len <= SPI_MAX_BYTES_LIMIT; len++) begin
      for (int num_bytes = 0; num_bytes <= MAX_FRAME_BYTES - 3; num_bytes++) begin
        if (num_bytes == len) continue;
        if ((num_bytes > len + 2) && (num_bytes != MAX_FRAME_BYTES - 3)) continue;
        dropped_before = crc_frames_dropped;
        data = {random_data(), random_data()};
        frame(crc_write_bits(ADDR_W'(random_address()), 8'(len), num_bytes, data),
              BYTE_BITS * (num_bytes + 3));
        wait_clocks(3);
        cases++;
        if (crc_frames_dropped != dropped_before + 1) begin
          report_error(
              $sformatf(
              "LEN %0d with %0d data bytes and a good CRC was not predicted dropped", len, num_bytes
              ));
        end
      end
    end
    // Reads of every LEN, then illegal LEN values and wrong lengths
    for (int len = 1; len <= SPI_MAX_BYTES_LIMIT; len++) begin
      crc_read(len, len + 1, 8'(len));
      u_master.read_frame_crc(ADDR_W'(ADDR_SNAPSHOT_FIRST + len - 1), 8'(len), len + 1, data[63:0],
                              snapshot_crc, snapshot_crc_ok);
      cases++;
      if (!snapshot_crc_ok)
        report_error($sformatf("CRC read of the snapshot, LEN %0d: bad CRC", len));
      crc_read(0, len + 1 + int'($urandom_range(1, MAX_FRAME_BYTES - len - 2)), 8'(len));
      crc_read(0, int'($urandom_range(1, len)), 8'(len));
    end
    foreach (illegal_lens[index]) crc_read(0, 1, illegal_lens[index]);
    for (int len = 0; len <= SPI_MAX_BYTES_LIMIT + 1; len++) crc_read(0, len + 1, 8'(len));
    // Every frame length, nothing applied that the drop rules stop
    for (int num_bits = 0; num_bits <= LONGEST_CHECKED_BITS + BYTE_BITS; num_bits++) begin
      frame(command_bits(1'b1, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
      frame(command_bits(1'b0, ADDR_W'($urandom_range(0, NUM_ADDRS - 1))), num_bits);
    end
    // The mode is taken at the frame start: a change in the middle of a frame acts on the next
    for (int trial = 0; trial < 24; trial++) begin
      fork
        random_crc_frame();
        begin
          wait_clocks(int'($urandom_range(12, 60)));
          crc_enable = !crc_enable;
        end
      join
      random_crc_frame();
    end
    set_crc_mode(1'b1);
    repeat (RANDOM_CRC_FRAMES / 2) random_crc_frame();
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 211);
    repeat (RANDOM_CRC_FRAMES / 2) random_crc_frame();
    // Reset in the middle of a CRC frame; the mode input stays set
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 0);
    for (int trial = 0; trial < 12; trial++) begin
      fork
        u_master.write_regs_crc(ADDR_W'(random_address()), SPI_MAX_BYTES_LIMIT, random_data());
        begin
          wait_clocks(int'($urandom_range(20, 120)));
          rst_n = 1'b0;
          wait_clocks(int'($urandom_range(1, 3)));
          rst_n = 1'b1;
        end
      join
      random_crc_frame();
      random_crc_frame();
    end
    // Back to frames without CRC
    set_crc_mode(1'b0);
    repeat (40) random_frame();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_master.set_seed(seed);
    errors = 0;
    cases = 0;
    clock_count = 0;
    frames_applied = 0;
    frames_dropped = 0;
    frames_read = 0;
    frames_reset = 0;
    prev_cs_n = 1'b1;
    prev_sclk = 1'b0;
    clocks_since_reset = 0;
    pin_rises = 0;
    pin_frame_start = 0;
    pin_last_rise = 0;
    pin_frame_disturbed = 1'b0;
    live_changes_on = 1'b0;
    crc_enable = 1'b0;
    crc_frames_applied = 0;
    crc_frames_error = 0;
    crc_frames_dropped = 0;
    crc_frames_read = 0;
    crc_truncations_sent = 0;
    crc_truncations_matching = 0;
    crc_truncations_applied = 0;
    crc_matching_cuts_applied = 0;
    crc_frame_vectors_checked = 0;
    crc_flips_injected = 0;
    crc_flips_applied = 0;
    crc_vectors_checked = 0;
    for (int inst = 0; inst < NUM_DUTS; inst++) begin
      frames_closed[inst] = 0;
      miso_change_time[inst] = 0;
      in_frame[inst] = 1'b0;
      ignore_frame[inst] = 1'b1;
      apply_due[inst] = -1;
      drop_due[inst] = -1;
      crc_error_due[inst] = -1;
      frame_crc_mode[inst] = 1'b0;
      snapshot_window_first[inst] = -1;
      busy_open_until[inst] = -1;
      busy_open_high[inst] = 1'b0;
      snapshot_strobes[inst] = 0;
      frame_bits_count[inst] = 0;
      fetch_late_byte[inst] = -1;
      dut_applies[inst] = 0;
      dut_drops[inst] = 0;
      dut_crc_errors[inst] = 0;
    end
    for (int addr = 0; addr < NUM_ADDRS; addr++) begin
      live_value[addr] = DATA_W'($urandom);
      live_change_clock[addr] = 0;
    end
    rst_n = 1'b0;  // reset from power-up; the flops start from random values
    #1;
    wait_clocks(3 + int'($urandom_range(0, 2)));
    rst_n = 1'b1;
    wait_clocks(6);
    live_changes_on = 1'b1;
    test_basic_writes_reads();
    test_every_address();
    test_every_length();
    test_back_to_back();
    test_speeds();
    test_reset_mid_frame();
    set_speed(MIN_HALF_PERIOD_NS, MIN_GAP_NS, 57);
    repeat (RANDOM_FRAMES / 4) random_frame();
    wait_clocks(10);
    $display("tb_spi_slave: frames applied %0d, dropped %0d, read %0d, cut by reset %0d",
             frames_applied, frames_dropped, frames_read, frames_reset);
    test_crc_vectors();
    test_crc_frames();
    wait_clocks(10);
    $display("FIGURE tb_spi_slave crc_vectors_checked=%0d", crc_vectors_checked);
    $display("FIGURE tb_spi_slave crc_single_bit_flips_injected=%0d applied=%0d target=0",
             crc_flips_injected, crc_flips_applied);
    $display("FIGURE tb_spi_slave crc_frames applied=%0d crc_error=%0d dropped=%0d read=%0d",
             crc_frames_applied, crc_frames_error, crc_frames_dropped, crc_frames_read);
    $display("FIGURE tb_spi_slave crc_truncations_passed_as_shorter_frame=%0d target=0",
             crc_matching_cuts_applied);
    $display("FIGURE tb_spi_slave crc_truncations_passed=%0d target=0 truncations=%0d %s=%0d",
             crc_truncations_applied, crc_truncations_sent, "matching_last_byte",
             crc_truncations_matching);
    $display("FIGURE tb_spi_slave crc_frame_vectors_checked=%0d", crc_frame_vectors_checked);
    $display("RESULT tb_spi_slave cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_spi_slave: %0d errors", errors);
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "tb_spi_slave: watchdog expired after %0d clocks", WATCHDOG_CLOCKS);
  end

  // Strobes are single clocks and never overlap
  for (genvar inst = 0; inst < NUM_DUTS; inst++) begin : g_assert
    logic apply_seen;
    logic drop_seen;
    assign apply_seen = wr_apply[inst];
    assign drop_seen  = drop[inst];
    assert property (@(posedge clk) disable iff (!rst_n) apply_seen |=> !apply_seen)
    else $error("dut %0d: o_wr_apply longer than one clock", inst);
    assert property (@(posedge clk) disable iff (!rst_n) drop_seen |=> !drop_seen)
    else $error("dut %0d: o_drop longer than one clock", inst);
    assert property (@(posedge clk) disable iff (!rst_n) !(apply_seen && drop_seen))
    else $error("dut %0d: o_wr_apply and o_drop together", inst);
    logic crc_error_seen;
    assign crc_error_seen = crc_error[inst];
    assert property (@(posedge clk) disable iff (!rst_n) crc_error_seen |=> !crc_error_seen)
    else $error("dut %0d: o_crc_error longer than one clock", inst);
    assert property (@(posedge clk) disable iff (!rst_n)
        !(crc_error_seen && (apply_seen || drop_seen)))
    else $error("dut %0d: o_crc_error with o_wr_apply or o_drop", inst);
  end

endmodule
