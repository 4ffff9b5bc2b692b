// Behavioral SPI master for the olive_sync benches: mode 0 (CPOL = 0, CPHA = 0), MSB first,
// time-based. MOSI changes on the SCLK fall and MISO is sampled on the SCLK rise; optional random
// stretching of every phase models a slow or irregular host without breaking the minimum timing.
`timescale 1ns / 1ps
module olive_sync_tb_spi_master (
    output logic o_sclk,
    output logic o_cs_n,
    output logic o_mosi,
    input  logic i_miso
);

  localparam int DEFAULT_HALF_PERIOD_NS = 100;  // 5 MHz SCLK
  localparam int DEFAULT_GAP_NS = 150;
  localparam int FRAME_MAX_BITS = 128;
  localparam int BYTE_BITS = 8;
  localparam int MAX_DATA_BYTES = 8;
  localparam int DEFAULT_SEED = 32'h5EED_0001;
  localparam logic CMD_WRITE = 1'b1;
  localparam logic CMD_READ = 1'b0;

  int half_period_ns;
  int gap_ns;
  int jitter_max_ns;
  int unsigned jitter_state;
  bit frame_active;
  int unsigned frame_count;

  initial begin
    o_sclk = 1'b0;
    o_cs_n = 1'b1;
    o_mosi = 1'b0;
    half_period_ns = DEFAULT_HALF_PERIOD_NS;
    gap_ns = DEFAULT_GAP_NS;
    jitter_max_ns = 0;
    jitter_state = DEFAULT_SEED;
    frame_active = 1'b0;
    frame_count = 0;
  end

  task automatic set_half_period_ns(input int half_period);
    if (half_period < 1) $fatal(1, "spi master: half period %0d ns is not positive", half_period);
    half_period_ns = half_period;
  endtask

  task automatic set_gap_ns(input int gap);
    if (gap < 1) $fatal(1, "spi master: gap %0d ns is not positive", gap);
    gap_ns = gap;
  endtask

  // Zero disables the stretching; otherwise each phase grows by 0..max_ns, uniformly
  task automatic set_jitter_ns(input int max_ns);
    if (max_ns < 0) $fatal(1, "spi master: jitter %0d ns is negative", max_ns);
    jitter_max_ns = max_ns;
  endtask

  // Private generator, so that enabling jitter leaves the bench's own random stream unchanged
  task automatic set_seed(input int seed);
    jitter_state = (seed == 0) ? DEFAULT_SEED : seed;
  endtask

  // xorshift32
  function automatic int unsigned jitter_next();
    jitter_state = jitter_state ^ (jitter_state << 13);
    jitter_state = jitter_state ^ (jitter_state >> 17);
    jitter_state = jitter_state ^ (jitter_state << 5);
    return jitter_state;
  endfunction

  task automatic wait_phase(input int base_ns);
    int extra_ns;
    extra_ns = 0;
    if (jitter_max_ns > 0) extra_ns = int'(jitter_next() % (jitter_max_ns + 1));
    // Every phase is at least one nanosecond, so this delay is never zero
    /* verilator lint_off ZERODLY */
    #((base_ns + extra_ns) * 1ns);
    /* verilator lint_on ZERODLY */
  endtask

  task automatic frame_bits(input logic [127:0] mosi_bits, input int num_bits,
                            output logic [127:0] miso_bits);
    if ((num_bits < 0) || (num_bits > FRAME_MAX_BITS)) begin
      $fatal(1, "spi master: frame of %0d bits is out of 0..%0d", num_bits, FRAME_MAX_BITS);
    end
    if (frame_active) $fatal(1, "spi master: frame started while another is in progress");
    frame_active = 1'b1;
    miso_bits = '0;
    o_sclk = 1'b0;
    o_cs_n = 1'b0;
    o_mosi = (num_bits > 0) ? mosi_bits[FRAME_MAX_BITS-1] : 1'b0;
    wait_phase(gap_ns);
    for (int bit_index = 0; bit_index < num_bits; bit_index++) begin
      o_sclk = 1'b1;
      miso_bits[FRAME_MAX_BITS-1-bit_index] = i_miso;
      wait_phase(half_period_ns);
      o_sclk = 1'b0;
      if (bit_index + 1 < num_bits) begin
        o_mosi = mosi_bits[FRAME_MAX_BITS-2-bit_index];
        wait_phase(half_period_ns);
      end
    end
    // CS_n hold after the last SCLK fall, then the high time before any next frame
    wait_phase(gap_ns);
    o_cs_n = 1'b1;
    o_mosi = 1'b0;
    wait_phase(gap_ns);
    frame_count++;
    frame_active = 1'b0;
  endtask

  task automatic write_regs(input logic [6:0] addr, input int num_bytes, input logic [63:0] data);
    logic [FRAME_MAX_BITS-1:0] mosi_bits;
    logic [FRAME_MAX_BITS-1:0] miso_bits;
    if ((num_bytes < 0) || (num_bytes > MAX_DATA_BYTES)) begin
      $fatal(1, "spi master: write of %0d bytes is out of 0..%0d", num_bytes, MAX_DATA_BYTES);
    end
    mosi_bits = '0;
    mosi_bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {CMD_WRITE, addr};
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      mosi_bits[FRAME_MAX_BITS-1-BYTE_BITS*(byte_index+1)-:BYTE_BITS] =
          data[BYTE_BITS*byte_index+:BYTE_BITS];
    end
    frame_bits(mosi_bits, BYTE_BITS * (num_bytes + 1), miso_bits);
  endtask

  task automatic read_regs(input logic [6:0] addr, input int num_bytes, output logic [63:0] data);
    logic [FRAME_MAX_BITS-1:0] mosi_bits;
    logic [FRAME_MAX_BITS-1:0] miso_bits;
    if ((num_bytes < 0) || (num_bytes > MAX_DATA_BYTES)) begin
      $fatal(1, "spi master: read of %0d bytes is out of 0..%0d", num_bytes, MAX_DATA_BYTES);
    end
    mosi_bits = '0;
    mosi_bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {CMD_READ, addr};
    frame_bits(mosi_bits, BYTE_BITS * (num_bytes + 1), miso_bits);
    data = '0;
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      data[BYTE_BITS*byte_index+:BYTE_BITS] =
          miso_bits[FRAME_MAX_BITS-1-BYTE_BITS*(byte_index+1)-:BYTE_BITS];
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // CRC-protected frames (CONTROL.SPI_CRC_EN set): CRC-8, polynomial 0x07, initial value 0xFF,
  // MSB first, no final XOR.
  //   crc8_byte(crc, value)        one byte into a running CRC; start from CRC8_INIT
  //   write_regs_crc(addr, n, data)
  //       CMD, LEN = n, n data bytes (byte k in data[8k+7:8k]), CRC over CMD, LEN and the data
  //   write_frame_crc(addr, n, data, flip_bit, sent_bytes)
  //       the same frame, with frame bit flip_bit inverted (0 = MSB of CMD, -1 = none) and only
  //       the first sent_bytes bytes of the n + 3 clocked out (-1 = whole frame)
  //   read_regs_crc(addr, len, data, crc_ok)
  //       MOSI CMD, LEN, then len 0x00 bytes; data gets D0 .. D(len-1) from MISO, crc_ok whether
  //       the CRC byte after them matches CMD and the returned bytes
  //   read_frame_crc(addr, len_field, bytes_after_cmd, data, crc_byte, crc_ok)
  //       the same with any LEN value and any frame length (bad input); data and crc_byte as the
  //       frame returned them, crc_ok as above for min(len_field, 8) data bytes
  // ---------------------------------------------------------------------------------------------
  localparam logic [7:0] CRC8_POLY = 8'h07;
  localparam logic [7:0] CRC8_INIT = 8'hFF;
  localparam int CRC_FRAME_MAX_BYTES = FRAME_MAX_BITS / BYTE_BITS;

  function automatic logic [7:0] crc8_byte(input logic [7:0] crc, input logic [7:0] value);
    logic [7:0] result;
    result = crc;
    for (int bit_index = BYTE_BITS - 1; bit_index >= 0; bit_index--) begin
      if (result[7] ^ value[bit_index]) result = {result[6:0], 1'b0} ^ CRC8_POLY;
      else result = {result[6:0], 1'b0};
    end
    return result;
  endfunction

  task automatic write_frame_crc(input logic [6:0] addr, input int num_bytes,
                                 input logic [63:0] data, input int flip_bit, input int sent_bytes);
    logic [FRAME_MAX_BITS-1:0] mosi_bits;
    logic [FRAME_MAX_BITS-1:0] miso_bits;
    logic [7:0] crc;
    int frame_bytes;
    if ((num_bytes < 0) || (num_bytes > MAX_DATA_BYTES)) begin
      $fatal(1, "spi master: CRC write of %0d bytes is out of 0..%0d", num_bytes, MAX_DATA_BYTES);
    end
    frame_bytes = num_bytes + 3;
    if ((flip_bit < -1) || (flip_bit >= BYTE_BITS * frame_bytes)) begin
      $fatal(1, "spi master: flip of bit %0d outside a frame of %0d bytes", flip_bit, frame_bytes);
    end
    if ((sent_bytes < -1) || (sent_bytes > frame_bytes)) begin
      $fatal(1, "spi master: %0d bytes sent of a frame of %0d", sent_bytes, frame_bytes);
    end
    mosi_bits = '0;
    mosi_bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {CMD_WRITE, addr};
    mosi_bits[FRAME_MAX_BITS-1-BYTE_BITS-:BYTE_BITS] = 8'(num_bytes);
    crc = crc8_byte(crc8_byte(CRC8_INIT, {CMD_WRITE, addr}), 8'(num_bytes));
    for (int byte_index = 0; byte_index < num_bytes; byte_index++) begin
      mosi_bits[FRAME_MAX_BITS-1-BYTE_BITS*(byte_index+2)-:BYTE_BITS] =
          data[BYTE_BITS*byte_index+:BYTE_BITS];
      crc = crc8_byte(crc, data[BYTE_BITS*byte_index+:BYTE_BITS]);
    end
    mosi_bits[FRAME_MAX_BITS-1-BYTE_BITS*(num_bytes+2)-:BYTE_BITS] = crc;
    if (flip_bit >= 0) mosi_bits[FRAME_MAX_BITS-1-flip_bit] = !mosi_bits[FRAME_MAX_BITS-1-flip_bit];
    frame_bits(mosi_bits, BYTE_BITS * ((sent_bytes < 0) ? frame_bytes : sent_bytes), miso_bits);
  endtask

  task automatic write_regs_crc(input logic [6:0] addr, input int num_bytes,
                                input logic [63:0] data);
    write_frame_crc(addr, num_bytes, data, -1, -1);
  endtask

  task automatic read_frame_crc(input logic [6:0] addr, input logic [7:0] len_field,
                                input int bytes_after_cmd, output logic [63:0] data,
                                output logic [7:0] crc_byte, output bit crc_ok);
    logic [FRAME_MAX_BITS-1:0] mosi_bits;
    logic [FRAME_MAX_BITS-1:0] miso_bits;
    logic [7:0] crc;
    int data_bytes;
    if ((bytes_after_cmd < 0) || (bytes_after_cmd >= CRC_FRAME_MAX_BYTES)) begin
      $fatal(1, "spi master: CRC read of %0d bytes after CMD is out of range", bytes_after_cmd);
    end
    mosi_bits = '0;
    mosi_bits[FRAME_MAX_BITS-1-:BYTE_BITS] = {CMD_READ, addr};
    mosi_bits[FRAME_MAX_BITS-1-BYTE_BITS-:BYTE_BITS] = len_field;
    frame_bits(mosi_bits, BYTE_BITS * (bytes_after_cmd + 1), miso_bits);
    data_bytes = (int'(len_field) > MAX_DATA_BYTES) ? MAX_DATA_BYTES : int'(len_field);
    data = '0;
    crc = crc8_byte(CRC8_INIT, {CMD_READ, addr});
    for (int byte_index = 0; byte_index < data_bytes; byte_index++) begin
      data[BYTE_BITS*byte_index+:BYTE_BITS] =
          miso_bits[FRAME_MAX_BITS-1-BYTE_BITS*(byte_index+1)-:BYTE_BITS];
      crc = crc8_byte(crc, data[BYTE_BITS*byte_index+:BYTE_BITS]);
    end
    crc_byte = miso_bits[FRAME_MAX_BITS-1-BYTE_BITS*(data_bytes+1)-:BYTE_BITS];
    crc_ok   = (data_bytes + 1 <= bytes_after_cmd) && (crc_byte == crc);
  endtask

  task automatic read_regs_crc(input logic [6:0] addr, input int num_bytes,
                               output logic [63:0] data, output bit crc_ok);
    logic [7:0] crc_byte;
    if ((num_bytes < 1) || (num_bytes > MAX_DATA_BYTES)) begin
      $fatal(1, "spi master: CRC read of %0d bytes is out of 1..%0d", num_bytes, MAX_DATA_BYTES);
    end
    read_frame_crc(addr, 8'(num_bytes), num_bytes + 1, data, crc_byte, crc_ok);
  endtask

endmodule
