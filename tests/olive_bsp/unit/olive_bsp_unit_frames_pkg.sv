// Frames for the olive_bsp unit benches, written from the specification's field table: random
// records, the frame bits in bus order with their field and index, CRC-15 by polynomial long
// division, stuffing from SOF to the end of the CRC sequence, the record a receiver delivers.
package olive_bsp_unit_frames_pkg;
  import olive_bsp_pkg::*;

  // x^15 + x^14 + x^10 + x^8 + x^7 + x^4 + x^3 + 1 with its x^15 term
  localparam logic [CRC_W:0] GENERATOR = 16'b1100_0101_1001_1001;

  // One bit on the bus: its position (for a stuff bit, the frame bit after it) and value
  typedef struct {
    field_e field;
    int index;
    logic value;
    bit stuff;
  } bus_bit_t;

  function automatic int data_bytes(input frame_t frame);
    if (frame.rtr) return 0;
    return (frame.dlc > DATA_BYTES_MAX) ? DATA_BYTES_MAX : int'(frame.dlc);
  endfunction

  function automatic frame_t random_frame();
    frame_t frame;
    frame.id  = ID_W'({$urandom, $urandom});
    frame.ide = 1'($urandom);
    frame.rtr = ($urandom_range(3) == 0);
    frame.dlc = DLC_W'($urandom);
    for (int i = 0; i < DATA_BYTES_MAX; i++) frame.data[i] = BYTE_W'($urandom);
    return frame;
  endfunction

  // The record as a receiver writes it: extension 0 in base format, bytes not on the bus 0
  function automatic frame_t received_record(input frame_t frame);
    frame_t record;
    record = frame;
    if (!frame.ide) record.id[EXT_ID_W-1:0] = '0;
    for (int i = 0; i < DATA_BYTES_MAX; i++) if (i >= data_bytes(frame)) record.data[i] = '0;
    return record;
  endfunction

  function automatic logic [CRC_W-1:0] long_division(input bit message[$]);
    bit dividend[$];
    logic [CRC_W-1:0] remainder;
    dividend = message;
    for (int i = 0; i < CRC_W; i++) dividend.push_back(1'b0);
    for (int i = 0; i + CRC_W < dividend.size(); i++) begin
      if (dividend[i]) begin
        for (int k = 0; k <= CRC_W; k++) dividend[i+k] ^= GENERATOR[CRC_W-k];
      end
    end
    for (int k = 0; k < CRC_W; k++) remainder[CRC_W-1-k] = dividend[dividend.size()-CRC_W+k];
    return remainder;
  endfunction

  function automatic void push(ref bus_bit_t bits[$], input field_e field, input int index,
                               input logic value);
    bus_bit_t one;
    one.field = field;
    one.index = index;
    one.value = value;
    one.stuff = 1'b0;
    bits.push_back(one);
  endfunction

  // Frame bits from SOF to the last EOF bit, unstuffed, the ACK slot at the given level
  function automatic void frame_bits(input frame_t frame, input logic ack_level,
                                     output bus_bit_t bits[$]);
    bit message[$];
    logic [CRC_W-1:0] crc;
    bits = {};
    push(bits, FLD_SOF, 0, DOMINANT);
    for (int i = 0; i < BASE_ID_W; i++) push(bits, FLD_ID_A, i, frame.id[ID_W-1-i]);
    push(bits, FLD_SRR_RTR, 0, frame.ide ? RECESSIVE : frame.rtr);
    push(bits, FLD_IDE, 0, frame.ide);
    if (frame.ide) begin
      for (int i = 0; i < EXT_ID_W; i++) push(bits, FLD_ID_B, i, frame.id[EXT_ID_W-1-i]);
      push(bits, FLD_RTR, 0, frame.rtr);
      push(bits, FLD_R1, 0, DOMINANT);
    end
    push(bits, FLD_R0, 0, DOMINANT);
    for (int i = 0; i < DLC_W; i++) push(bits, FLD_DLC, i, frame.dlc[DLC_W-1-i]);
    for (int i = 0; i < BYTE_W * data_bytes(frame); i++)
    push(bits, FLD_DATA, i, frame.data[i/BYTE_W][BYTE_W-1-(i%BYTE_W)]);
    foreach (bits[i]) message.push_back(bits[i].value);
    crc = long_division(message);
    for (int i = 0; i < CRC_W; i++) push(bits, FLD_CRC, i, crc[CRC_W-1-i]);
    push(bits, FLD_CRC_DELIM, 0, RECESSIVE);
    push(bits, FLD_ACK_SLOT, 0, ack_level);
    push(bits, FLD_ACK_DELIM, 0, RECESSIVE);
    for (int i = 0; i < EOF_BITS; i++) push(bits, FLD_EOF, i, RECESSIVE);
  endfunction

  // Stuff bits after five equal bits from SOF to the last CRC bit (and one due after it); a stuff
  // bit names the position of the frame bit after it
  function automatic void stuffed(input bus_bit_t bits[$], output bus_bit_t bus[$]);
    int   run;
    logic previous;
    bit   in_region;
    bus = {};
    run = 0;
    previous = RECESSIVE;
    foreach (bits[i]) begin
      in_region = (bits[i].field inside {[FLD_SOF : FLD_CRC]});
      if (i > 0 && run == STUFF_WIDTH) begin
        bus_bit_t stuff_bit;
        stuff_bit = bits[i];
        stuff_bit.value = ~previous;
        stuff_bit.stuff = 1'b1;
        bus.push_back(stuff_bit);
        run = 1;
        previous = stuff_bit.value;
      end
      bus.push_back(bits[i]);
      if (in_region) begin
        run = (i > 0 && bits[i].value == previous) ? run + 1 : 1;
        previous = bits[i].value;
      end else begin
        run = 0;
      end
    end
  endfunction

endpackage
