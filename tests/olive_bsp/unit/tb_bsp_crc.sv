// Unit test of olive_bsp_crc: the specification's worked examples, random frames against an
// independent CRC-15 (polynomial long division), a cycle model of the register, the CRC sequence
// walked out by o_next_msb with a zero remainder after it, corrupted sequences, reset and restart.
`timescale 1ns / 1ps
module tb_bsp_crc;
  import olive_bsp_pkg::*;

  localparam time HALF_PERIOD = 12.5ns;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int MAX_GAP_CLOCKS = 3;
  localparam int RANDOM_FRAMES = 3000;
  localparam int MAX_FRAME_BITS = 100;
  localparam int PER_MILLE = 1000;
  localparam int PAUSE_PER_MILLE = 100;
  localparam int CORRUPT_PER_MILLE = 250;
  localparam int RESET_PER_MILLE = 30;
  localparam int RESTART_PER_MILLE = 30;
  // x^15 + x^14 + x^10 + x^8 + x^7 + x^4 + x^3 + 1 with its x^15 term, for the long division
  localparam logic [CRC_W:0] GENERATOR = 16'b1100_0101_1001_1001;

  logic clk;
  logic rst_n;
  logic step;
  logic bus_bit;
  logic sof;
  logic shift;
  logic [CRC_W-1:0] crc;
  logic next_msb;
  logic zero;

  olive_bsp_crc dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step(step),
      .i_bit(bus_bit),
      .i_sof(sof),
      .i_shift(shift),
      .o_crc(crc),
      .o_next_msb(next_msb),
      .o_zero(zero)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int cases;
  int errors;
  int frames_checked;
  int corrupted_checked;
  int examples_checked;

  bit model_known;
  logic [CRC_W-1:0] model_crc;
  logic seen_next_msb;

  function automatic void check(bit condition, string what);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // Independent CRC: remainder of the message times x^15 divided by the generator, mod 2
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

  // The specification's register step, for the cycle model
  function automatic logic [CRC_W-1:0] register_step(input logic [CRC_W-1:0] value,
                                                     input logic bit_value);
    logic feedback;
    feedback = bit_value ^ value[CRC_W-1];
    return {value[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
  endfunction

  function automatic logic [CRC_W-1:0] model_next(input logic bit_value, input logic sof_now,
                                                  input logic shift_now);
    logic [CRC_W-1:0] base;
    base = sof_now ? CRC_INIT : model_crc;
    return shift_now ? register_step(base, bit_value) : base;
  endfunction

  task automatic cycle(input logic step_now, input logic bit_value, input logic sof_now,
                       input logic shift_now, input logic rst_now);
    step = step_now;
    bus_bit = bit_value;
    sof = sof_now;
    shift = shift_now;
    rst_n = ~rst_now;
    #1;
    if (step_now) seen_next_msb = next_msb;
    if (model_known) begin
      check(crc === model_crc, $sformatf("o_crc %h, model %h", crc, model_crc));
      check(zero === (model_crc == '0), $sformatf("o_zero %b with model %h", zero, model_crc));
      if (step_now)
        check(next_msb === model_next(bit_value, sof_now, shift_now) [CRC_W-1], $sformatf(
              "o_next_msb %b, model next %h", next_msb, model_next(bit_value, sof_now, shift_now)));
    end
    @(posedge clk);
    if (rst_now) begin
      model_known = 1'b1;
      model_crc   = '0;
    end else if (step_now && model_known) begin
      model_crc = model_next(bit_value, sof_now, shift_now);
    end
    #1;
  endtask

  // Non-step clocks: random bit and SOF (shift is only ever driven in a step)
  task automatic bus_step(input logic bit_value, input logic sof_now, input logic shift_now);
    int clocks;
    clocks = $urandom_range(MAX_GAP_CLOCKS);
    for (int i = 0; i < clocks; i++) cycle(1'b0, 1'($urandom), 1'($urandom), 1'b0, 1'b0);
    cycle(1'b1, bit_value, sof_now, shift_now, 1'b0);
  endtask

  task automatic do_reset(input int clocks);
    for (int i = 0; i < clocks; i++) cycle(1'($urandom), 1'($urandom), 1'($urandom), 1'b0, 1'b1);
  endtask

  // One frame from SOF to the end of the CRC sequence. message[0] is SOF. The transmitter's CRC
  // bits are the o_next_msb values; corrupt_at >= 0 flips that CRC bit on the bus instead.
  // Steps without a shift (stuff bits) come in between at random.
  task automatic send_frame(input bit message[$], input logic [CRC_W-1:0] expected_crc,
                            input int corrupt_at, input string label);
    logic [CRC_W-1:0] expected;
    expected = long_division(message);
    check(expected == expected_crc, $sformatf(
          "%s: long division %h, expected %h", label, expected, expected_crc));
    foreach (message[i]) begin
      if (i > 0 && $urandom_range(PER_MILLE - 1) < PAUSE_PER_MILLE)
        bus_step(1'($urandom), 1'b0, 1'b0);
      bus_step(message[i], i == 0, 1'b1);
    end
    check(crc === expected, $sformatf(
          "%s: register %h after the data, expected %h", label, crc, expected));
    for (int k = 0; k < CRC_W; k++) begin
      logic crc_bit;
      // After a corrupted bit the register no longer walks the expected sequence out
      if (corrupt_at < 0 || k <= corrupt_at)
        check(
            seen_next_msb === expected[CRC_W-1-k], $sformatf(
            "%s: CRC bit %0d to send %b, expected %b", label, k, seen_next_msb, expected[CRC_W-1-k]
            ));
      crc_bit = expected[CRC_W-1-k] ^ (k == corrupt_at);
      if ($urandom_range(PER_MILLE - 1) < PAUSE_PER_MILLE) bus_step(1'($urandom), 1'b0, 1'b0);
      bus_step(crc_bit, 1'b0, 1'b1);
    end
    check(zero === (corrupt_at < 0), $sformatf(
          "%s: o_zero %b after the CRC sequence (corrupted bit %0d)", label, zero, corrupt_at));
    if (corrupt_at >= 0) corrupted_checked++;
    else frames_checked++;
    // Delimiter, ACK and EOF bits are not shifted: the register holds
    for (int i = 0; i < 4; i++) bus_step(1'($urandom), 1'b0, 1'b0);
    check(zero === (corrupt_at < 0), $sformatf("%s: o_zero held after the CRC sequence", label));
  endtask

  function automatic void from_text(input string text, output bit message[$]);
    message = {};
    for (int i = 0; i < text.len(); i++) message.push_back(text[i] == "1");
  endfunction

  task automatic worked_examples();
    string texts[4];
    logic [CRC_W-1:0] values[4];
    bit message[$];
    texts[0] = "00010010001100000100001000100100010";
    values[0] = 15'h04B7;
    texts[1] = "000000000000000000100000000";
    values[1] = 15'h4426;
    texts[2] = "011010101111110011011110000000011000011";
    values[2] = 15'h56D8;
    texts[3] = {
      "0011001111001100000001000000000000010001111111101111101011111010000000",
      "011111111111111111111111111111111"
    };
    values[3] = 15'h5BE3;
    foreach (texts[i]) begin
      from_text(texts[i], message);
      send_frame(message, values[i], -1, $sformatf("worked example %0d", i + 1));
      examples_checked++;
      send_frame(message, values[i], $urandom_range(CRC_W - 1), $sformatf(
                 "worked example %0d, corrupted", i + 1));
    end
  endtask

  task automatic random_frames(input int count);
    bit message[$];
    for (int frame = 0; frame < count; frame++) begin
      int length;
      int corrupt_at;
      length  = $urandom_range(MAX_FRAME_BITS, 1);
      message = {};
      message.push_back(DOMINANT);
      for (int i = 1; i < length; i++) message.push_back(1'($urandom));
      corrupt_at = ($urandom_range(PER_MILLE - 1) < CORRUPT_PER_MILLE) ? $urandom_range(CRC_W - 1) :
          -1;
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) do_reset($urandom_range(3, 1));
      // Restart: part of a frame, then a new SOF starts the register from its initial value
      if ($urandom_range(PER_MILLE - 1) < RESTART_PER_MILLE) begin
        int partial;
        partial = $urandom_range(30, 1);
        for (int i = 0; i < partial; i++) bus_step(1'($urandom), i == 0, 1'b1);
      end
      send_frame(message, long_division(message), corrupt_at, $sformatf("random frame %0d", frame));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cases = 0;
    errors = 0;
    frames_checked = 0;
    corrupted_checked = 0;
    examples_checked = 0;
    model_known = 1'b0;
    model_crc = '0;
    step = 1'b0;
    bus_bit = 1'b1;
    sof = 1'b0;
    shift = 1'b0;
    rst_n = 1'b1;
    // Random initial state: steps of random input before the first reset
    for (int i = 0; i < 3; i++) cycle(1'($urandom), 1'($urandom), 1'($urandom), 1'b0, 1'b0);
    do_reset(2);
    check(crc === '0 && zero === 1'b1, "register 0 after reset");
    worked_examples();
    // Reset in operation in the middle of a frame: the register is 0, and the next frame is good
    begin
      bit message[$];
      for (int i = 0; i < 20; i++) bus_step(1'($urandom), i == 0, 1'b1);
      do_reset(1);
      check(crc === '0 && zero === 1'b1, "register 0 after reset in operation");
      from_text("00010010001100000100001000100100010", message);
      send_frame(message, 15'h04B7, -1, "worked example 1 after reset in operation");
    end
    random_frames(RANDOM_FRAMES);
    // Bad input: random steps with random SOF and shift, checked by the cycle model
    for (int i = 0; i < 20000; i++) begin
      if ($urandom_range(PER_MILLE - 1) < 2) do_reset(1);
      bus_step(1'($urandom), $urandom_range(15) == 0, 1'($urandom));
    end
    $display("FIGURE tb_bsp_crc worked_examples_checked=%0d of 4", examples_checked);
    $display("FIGURE tb_bsp_crc frames_zero_remainder=%0d corrupted_nonzero=%0d", frames_checked,
             corrupted_checked);
    $display("RESULT tb_bsp_crc cases=%0d errors=%0d", cases, errors);
    $finish;
  end

endmodule
