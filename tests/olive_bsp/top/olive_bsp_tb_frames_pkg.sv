// Frame helpers of the olive_bsp top bench, written from ISO 11898-1 (classical frames) and the
// olive_bsp specification: bus bit sequences, CRC-15, stuffing, arbitration order and a seeded
// random frame generator.
`timescale 1ns / 1ps
package olive_bsp_tb_frames_pkg;
  import olive_bsp_pkg::*;

  typedef bit bit_queue_t[$];

  // Protocol constants of ISO 11898-1 (classical frames), typed in for the bench so that its
  // models do not share them with the design's package
  localparam logic [14:0] CAN_CRC_POLY = 15'h4599;
  localparam logic [14:0] CAN_CRC_INIT = 15'h0000;
  localparam int CAN_STUFF_WIDTH = 5;
  localparam int CAN_EOF_BITS = 7;
  localparam int CAN_INTERMISSION_BITS = 3;
  localparam int CAN_SUSPEND_BITS = 8;
  localparam int CAN_FLAG_BITS = 6;
  localparam int CAN_DELIM_BITS = 8;
  localparam int CAN_INTEGRATION_BITS = 11;
  localparam int CAN_IDLE_RUN_BITS = 11;
  localparam int CAN_DOMINANT_SEQUENCE = 8;

  // Number of data bytes on the bus: none for a remote frame, else min(DLC, 8)
  function automatic int data_bytes(input frame_t frame);
    if (frame.rtr) return 0;
    return (frame.dlc > DATA_BYTES_MAX) ? DATA_BYTES_MAX : int'(frame.dlc);
  endfunction

  // The record as a receiver stores it: extension zero in base format, bytes off the bus zero
  function automatic frame_t normalize(input frame_t frame);
    frame_t result;
    int count;
    result = frame;
    if (!frame.ide) result.id[EXT_ID_W-1:0] = '0;
    count = data_bytes(frame);
    for (int i = 0; i < DATA_BYTES_MAX; i++) begin
      if (i >= count) result.data[i] = '0;
    end
    return result;
  endfunction

  function automatic void push_value(ref bit_queue_t bits, input logic [63:0] value,
                                     input int width);
    for (int i = width - 1; i >= 0; i--) bits.push_back(value[i]);
  endfunction

  // Frame bits from SOF to the end of the data field, bus order, 0 = dominant
  function automatic bit_queue_t frame_bits(input frame_t frame);
    bit_queue_t bits;
    int count;
    bits.push_back(DOMINANT);
    push_value(bits, 64'(frame.id[ID_W-1-:BASE_ID_W]), BASE_ID_W);
    if (frame.ide) begin
      bits.push_back(RECESSIVE);  // SRR
      bits.push_back(RECESSIVE);  // IDE
      push_value(bits, 64'(frame.id[EXT_ID_W-1:0]), EXT_ID_W);
      bits.push_back(frame.rtr);
      bits.push_back(DOMINANT);  // r1
      bits.push_back(DOMINANT);  // r0
    end else begin
      bits.push_back(frame.rtr);
      bits.push_back(DOMINANT);  // IDE
      bits.push_back(DOMINANT);  // r0
    end
    push_value(bits, 64'(frame.dlc), DLC_W);
    count = data_bytes(frame);
    for (int i = 0; i < count; i++) push_value(bits, 64'(frame.data[i]), BYTE_W);
    return bits;
  endfunction

  function automatic logic [CRC_W-1:0] crc15(input bit_queue_t bits);
    logic [CRC_W-1:0] crc;
    bit feedback;
    crc = CAN_CRC_INIT;
    foreach (bits[i]) begin
      feedback = bits[i] ^ crc[CRC_W-1];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CAN_CRC_POLY;
    end
    return crc;
  endfunction

  // Frame bits from SOF to the last CRC bit
  function automatic bit_queue_t frame_bits_with_crc(input frame_t frame);
    bit_queue_t bits;
    logic [CRC_W-1:0] crc;
    bits = frame_bits(frame);
    crc  = crc15(bits);
    push_value(bits, 64'(crc), CRC_W);
    return bits;
  endfunction

  // Stuffing: after five equal bits one of the opposite value, which counts in the next run;
  // a stuff bit due after the last CRC bit is included
  function automatic bit_queue_t stuff_bits(input bit_queue_t bits);
    bit_queue_t stuffed;
    int run;
    bit last;
    run  = 0;
    last = RECESSIVE;
    foreach (bits[i]) begin
      stuffed.push_back(bits[i]);
      run  = (i > 0 && bits[i] == last) ? run + 1 : 1;
      last = bits[i];
      if (run == CAN_STUFF_WIDTH) begin
        stuffed.push_back(!last);
        last = !last;
        run  = 1;
      end
    end
    return stuffed;
  endfunction

  // The bits a transmitter sends from SOF to the end of the CRC sequence, stuff bits included
  function automatic bit_queue_t stuffed_frame(input frame_t frame);
    return stuff_bits(frame_bits_with_crc(frame));
  endfunction

  // Arbitration field in bus order: ID_A, SRR/RTR, IDE, then ID_B and RTR for extended frames
  function automatic bit_queue_t arbitration_bits(input frame_t frame);
    bit_queue_t bits;
    bit_queue_t all;
    int length;
    all = frame_bits(frame);
    length = frame.ide ? 32 : 13;
    for (int i = 1; i <= length; i++) bits.push_back(all[i]);
    return bits;
  endfunction

  // 1 when frame a wins arbitration against frame b (first differing bit dominant in a)
  function automatic bit wins_against(input frame_t a, input frame_t b);
    bit_queue_t bits_a;
    bit_queue_t bits_b;
    int length;
    bits_a = arbitration_bits(a);
    bits_b = arbitration_bits(b);
    length = (bits_a.size() < bits_b.size()) ? bits_a.size() : bits_b.size();
    for (int i = 0; i < length; i++) begin
      if (bits_a[i] != bits_b[i]) return bits_a[i] == DOMINANT;
    end
    return 0;
  endfunction

  // Same arbitration field: two such frames would collide after arbitration
  function automatic bit same_arbitration(input frame_t a, input frame_t b);
    return arbitration_bits(a) == arbitration_bits(b);
  endfunction

  function automatic string frame_text(input frame_t frame);
    string  text;
    frame_t shown;
    shown = normalize(frame);
    if (shown.ide) text = $sformatf("ext %08x", shown.id);
    else text = $sformatf("base %03x", shown.id[ID_W-1-:BASE_ID_W]);
    text = {text, shown.rtr ? " remote" : " data", $sformatf(" dlc %0d", shown.dlc)};
    for (int i = 0; i < data_bytes(shown); i++) text = {text, $sformatf(" %02x", shown.data[i])};
    return text;
  endfunction

  // Seeded frame source: every format and DLC, with garbage in the bits the bus does not carry
  class frame_generator;
    int unsigned draws;

    // Draws come from the calling process's generator, seeded once by the bench
    function new();
      draws = 0;
    endfunction

    function frame_t make(input bit extended, input bit remote, input int dlc);
      frame_t frame;
      frame.id  = ID_W'($urandom());
      frame.ide = extended;
      frame.rtr = remote;
      frame.dlc = DLC_W'(dlc);
      for (int i = 0; i < DATA_BYTES_MAX; i++) frame.data[i] = BYTE_W'($urandom());
      draws++;
      return frame;
    endfunction

    function frame_t random_frame();
      return make(1'($urandom()), ($urandom_range(0, 3) == 0), $urandom_range(0, 15));
    endfunction

    // The combination number k of the 64 formats: extended, remote, DLC
    function frame_t format_frame(input int combination);
      return make(combination[5], combination[4], combination[3:0]);
    endfunction
  endclass

endpackage
