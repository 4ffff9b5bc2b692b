// CRC write framing over the pins: CMD, LEN, D0 .. D(LEN-1), CRC. Frames cut at every byte
// boundary, frames built so that the cut frame's last byte is the CRC of the bytes before it (a
// zero residue, as an old-format frame would have), bad-CRC, bad-LEN and over-long frames are
// sent among good ones; registers, counters and flags read back show that none but the good
// frames is applied, each refusal counted as the specification's drop rules say.
`timescale 1ns / 1ps
module tb_top_spi_crc;
  import olive_sync_pkg::*;

  localparam longint WATCHDOG_CLOCKS = 8_000_000;
  localparam int RESET_CLOCKS = 4;
  localparam int SETTLE_CLOCKS = 1200;
  localparam int ROUNDS = 10;
  localparam int RESET_ROUND = ROUNDS / 2;
  localparam int BAD_CRC_FRAMES = 4;
  localparam int BYTE_BITS = 8;
  localparam int FRAME_BITS = 128;
  localparam int FRAME_OVERHEAD = 3;  // CMD, LEN, CRC
  localparam logic [7:0] CRC8_INIT = 8'hFF;
  localparam logic [7:0] CMD_WRITE = 8'h80;
  // Writable registers without side effects beyond the shadow: IRQ_MASK2 and the shadow set
  localparam logic [ADDR_W-1:0] TARGET_FIRST = ADDR_IRQ_MASK2;
  localparam logic [ADDR_W-1:0] TARGET_LAST = ADDR_SHADOW_SAM;
  localparam int TARGETS = int'(TARGET_LAST) - int'(TARGET_FIRST) + 1;
  localparam logic [7:0] IRQ_MASK2_BITS = 8'h0F;
  // Read-only addresses whose command byte has a CRC of 4 and of 3: CMD, LEN alone has a zero
  // residue there
  localparam int ZERO_RESIDUE_CMD_ADDRS = 2;
  localparam logic [ADDR_W-1:0] ZERO_RESIDUE_CMD_ADDR[ZERO_RESIDUE_CMD_ADDRS] = '{
      ADDR_ACTIVE_PHASE_SEG1,
      ADDR_ACTIVE_PHASE_SEG2
  };
  // Registers read around every refused frame: STATUS .. ACTIVE_SAM
  localparam logic [ADDR_W-1:0] STATE_FIRST = ADDR_STATUS;
  localparam int STATE_BYTES = int'(ADDR_ACTIVE_SAM) - int'(ADDR_STATUS) + 1;
  localparam logic [7:0] CONTROL_CRC = 8'h01 << CONTROL_SPI_CRC_EN;
  localparam logic [7:0] CONTROL_CLEAR = 8'h01 << CONTROL_CLEAR_COUNTERS;
  localparam logic [7:0] FLAGS_ALL = 8'h7F;
  localparam logic [7:0] FLAGS2_ALL = 8'h0F;
  localparam int COMMIT_POLL_CLOCKS = 600;
  localparam int COMMIT_POLLS = 100;

  typedef enum int {
    VERDICT_APPLY,
    VERDICT_DROP,
    VERDICT_CRC_ERROR
  } verdict_e;

  // Registers and counters as the host reads them
  typedef struct {
    logic [7:0] regs[STATE_BYTES];
    int drop_count;
    int crc_error_count;
  } state_t;

  logic clk;
  logic rst_n;
  logic can_rx;

  // Nobody transmits: the bus stays idle, so commits follow the good frames
  olive_sync_tb_harness #(
      .NAME           ("tb_top_spi_crc"),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .REMOTES        (1)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (1'b1),
      .i_tx_enable (1'b0),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd(1'b1),
      .o_remote_rxd(),
      .o_bus_line  ()
  );

  int seed;
  int errors;
  int cases;
  int truncated_frames;
  int truncated_applied;
  int zero_residue_frames;
  int crc_error_verdicts;
  int drop_verdicts;
  int good_frames;
  int good_applied;
  int bad_frames;
  int bad_applied;
  int commits_checked;

  task automatic check(input bit condition, input string what);
    cases++;
    if (!condition) begin
      errors++;
      $display("ERROR %s at %0.0f ns", what, $realtime);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frame model from the specification's CRC-8 and drop rules
  // ---------------------------------------------------------------------------------------------
  function automatic logic [7:0] crc_of(input logic [7:0] frame_bytes[$], input int count);
    logic [7:0] crc;
    crc = CRC8_INIT;
    for (int i = 0; i < count; i++) crc = u_harness.u_spi.crc8_byte(crc, frame_bytes[i]);
    return crc;
  endfunction

  // The verdict for the first count bytes of a write frame with CRC on
  function automatic verdict_e verdict_of(input logic [7:0] frame_bytes[$], input int count);
    int len_field;
    if (count < 2) return VERDICT_DROP;
    if (crc_of(frame_bytes, count) != 8'h00) return VERDICT_CRC_ERROR;
    len_field = int'(frame_bytes[1]);
    if ((len_field < 1) || (len_field > DEFAULT_SPI_MAX_BYTES)) return VERDICT_DROP;
    if (count - 1 != len_field + 2) return VERDICT_DROP;
    return VERDICT_APPLY;
  endfunction

  function automatic string verdict_name(input verdict_e verdict);
    case (verdict)
      VERDICT_APPLY: return "applied";
      VERDICT_DROP: return "dropped";
      default: return "CRC error";
    endcase
  endfunction

  // A whole frame: CMD, LEN, the data, the CRC over them
  function automatic void build_frame(input logic [ADDR_W-1:0] addr, input logic [7:0] data[$],
                                      ref logic [7:0] frame_bytes[$]);
    frame_bytes.delete();
    frame_bytes.push_back(CMD_WRITE | 8'(addr));
    frame_bytes.push_back(8'(data.size()));
    foreach (data[i]) frame_bytes.push_back(data[i]);
    frame_bytes.push_back(crc_of(frame_bytes, frame_bytes.size()));
  endfunction

  function automatic string bytes_text(input logic [7:0] frame_bytes[$], input int count);
    string text;
    text = "";
    for (int i = 0; i < count; i++) text = {text, $sformatf("%02h ", frame_bytes[i])};
    return (count == 0) ? "(empty)" : text;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pin access
  // ---------------------------------------------------------------------------------------------
  task automatic send_bytes(input logic [7:0] frame_bytes[$], input int count);
    logic [FRAME_BITS-1:0] bits;
    bits = '0;
    for (int i = 0; i < count; i++) bits[FRAME_BITS-1-BYTE_BITS*i-:BYTE_BITS] = frame_bytes[i];
    u_harness.spi_frame(bits, BYTE_BITS * count);
  endtask

  task automatic read_state(output state_t state);
    logic [63:0] data;
    int index;
    index = 0;
    while (index < STATE_BYTES) begin
      int chunk;
      chunk = (STATE_BYTES - index > DEFAULT_SPI_MAX_BYTES) ? DEFAULT_SPI_MAX_BYTES
          : STATE_BYTES - index;
      u_harness.spi_read(STATE_FIRST + ADDR_W'(index), chunk, data);
      for (int i = 0; i < chunk; i++) state.regs[index+i] = data[BYTE_BITS*i+:BYTE_BITS];
      index += chunk;
    end
    u_harness.spi_read(ADDR_SPI_DROP_COUNT, 1, data);
    state.drop_count = int'(data[7:0]);
    u_harness.spi_read(ADDR_SPI_CRC_ERROR_COUNT, 1, data);
    state.crc_error_count = int'(data[7:0]);
  endtask

  function automatic logic [7:0] reg_of(input state_t state, input logic [ADDR_W-1:0] addr);
    return state.regs[int'(addr)-int'(STATE_FIRST)];
  endfunction

  // FLAGS, IRQ_MASK (never written here, so 0) and FLAGS2 in one frame
  task automatic clear_flags();
    u_harness.spi_write(ADDR_FLAGS, 3, {40'h0, FLAGS2_ALL, 8'h00, FLAGS_ALL});
  endtask

  task automatic clear_counters();
    u_harness.spi_write(ADDR_CONTROL, 1, {56'h0, CONTROL_CRC | CONTROL_CLEAR});
  endtask

  // A write takes effect at a commit on the idle bus; polls SHADOW_PENDING with gaps between the
  // frames so that bit ends outside a frame come
  task automatic wait_commit(output bit committed);
    logic [7:0] status;
    committed = 1'b0;
    for (int poll = 0; poll < COMMIT_POLLS; poll++) begin
      repeat (COMMIT_POLL_CLOCKS) @(negedge clk);
      u_harness.read_reg(ADDR_STATUS, status);
      if (!status[STATUS_SHADOW_PENDING]) begin
        committed = 1'b1;
        return;
      end
    end
  endtask

  // The specification's refusal rules on the shadow set as read back
  function automatic bit shadow_legal(input state_t state);
    int prescaler;
    int prop;
    int ps1;
    int ps2;
    int sjw;
    prescaler = int'(reg_of(state, ADDR_SHADOW_PRESCALER));
    prop = int'(reg_of(state, ADDR_SHADOW_PROP_SEG));
    ps1 = int'(reg_of(state, ADDR_SHADOW_PHASE_SEG1));
    ps2 = int'(reg_of(state, ADDR_SHADOW_PHASE_SEG2));
    sjw = int'(reg_of(state, ADDR_SHADOW_SJW));
    return (prescaler >= 1) && (prop >= 1) && (prop <= 32) && (ps1 >= 1) && (ps1 <= 16) &&
        (ps2 >= 2) && (ps2 <= 16) && (sjw >= 1) && (sjw <= 16) && (sjw <= ps2) &&
        (reg_of(
        state, ADDR_SHADOW_MODE
    ) <= 8'd3) && (reg_of(
        state, ADDR_SHADOW_SAM
    ) <= 8'd1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------------
  // Mostly legal field values, so that most good frames commit and some are refused
  function automatic logic [7:0] field_value(input logic [ADDR_W-1:0] addr);
    case (addr)
      ADDR_IRQ_MASK2: return 8'($urandom);
      ADDR_SHADOW_PRESCALER: return 8'($urandom_range(8, 1));
      ADDR_SHADOW_PROP_SEG: return 8'($urandom_range(32, 1));
      ADDR_SHADOW_PHASE_SEG1: return 8'($urandom_range(16, 1));
      ADDR_SHADOW_PHASE_SEG2: return 8'($urandom_range(16, 2));
      ADDR_SHADOW_SJW: return 8'($urandom_range(16, 1));
      ADDR_SHADOW_MODE:
      return ($urandom_range(7, 0) == 0) ? 8'($urandom) : 8'($urandom_range(3, 0));
      default: return ($urandom_range(7, 0) == 0) ? 8'($urandom) : 8'($urandom_range(1, 0));
    endcase
  endfunction

  // A value that reads back differently from what the register holds now
  function automatic logic [7:0] changed_value(input state_t state, input logic [ADDR_W-1:0] addr);
    logic [7:0] now;
    now = reg_of(state, addr);
    if (addr == ADDR_IRQ_MASK2) return now ^ 8'($urandom_range(int'(IRQ_MASK2_BITS), 1));
    return now ^ 8'($urandom_range(255, 1));
  endfunction

  function automatic logic [7:0] read_back(input logic [ADDR_W-1:0] addr, input logic [7:0] value);
    return (addr == ADDR_IRQ_MASK2) ? (value & IRQ_MASK2_BITS) : value;
  endfunction

  task automatic random_target(output logic [ADDR_W-1:0] addr, output int len);
    addr = TARGET_FIRST + ADDR_W'($urandom_range(TARGETS - 1, 0));
    len  = $urandom_range(int'(TARGET_LAST) - int'(addr) + 1, 1);
    if (len > DEFAULT_SPI_MAX_BYTES) len = DEFAULT_SPI_MAX_BYTES;
  endtask

  // A frame the model does not apply: the registers, the pending bit and the commit flags stay,
  // the drop or the CRC-error counter counts once and its flag rises
  task automatic send_refused(input logic [7:0] frame_bytes[$], input int count, input string what,
                              output bit applied);
    state_t state_before;
    state_t state_after;
    verdict_e verdict;
    logic [7:0] status;
    logic [7:0] flags;
    logic [7:0] flags2;
    verdict = verdict_of(frame_bytes, count);
    check(verdict != VERDICT_APPLY, $sformatf(
          "%s: the model refuses %s", what, bytes_text(frame_bytes, count)));
    clear_flags();
    read_state(state_before);
    send_bytes(frame_bytes, count);
    read_state(state_after);
    applied = 1'b0;
    for (int addr = int'(TARGET_FIRST); addr <= int'(TARGET_LAST); addr++) begin
      if (reg_of(state_after, ADDR_W'(addr)) != reg_of(state_before, ADDR_W'(addr))) applied = 1'b1;
    end
    for (int addr = int'(ADDR_ACTIVE_PRESCALER); addr <= int'(ADDR_ACTIVE_SAM); addr++) begin
      if (reg_of(state_after, ADDR_W'(addr)) != reg_of(state_before, ADDR_W'(addr))) applied = 1'b1;
    end
    status = reg_of(state_after, ADDR_STATUS);
    if (status[STATUS_SHADOW_PENDING]) applied = 1'b1;
    flags  = reg_of(state_after, ADDR_FLAGS);
    flags2 = reg_of(state_after, ADDR_FLAGS2);
    if (flags[FLAG_CONFIG_COMMITTED] || flags[FLAG_CONFIG_REFUSED]) applied = 1'b1;
    check(!applied, $sformatf("%s: %s changed the registers", what, bytes_text(frame_bytes, count)
          ));
    check(state_after.drop_count == state_before.drop_count + ((verdict == VERDICT_DROP) ? 1 : 0),
          $sformatf(
          "%s: %s: SPI_DROP_COUNT %0d -> %0d, the frame is %s",
          what,
          bytes_text(
              frame_bytes, count
          ),
          state_before.drop_count,
          state_after.drop_count,
          verdict_name(
              verdict
          )
          ));
    check(
        state_after.crc_error_count == state_before.crc_error_count +
          ((verdict == VERDICT_CRC_ERROR) ? 1 : 0),
        $sformatf(
        "%s: %s: SPI_CRC_ERROR_COUNT %0d -> %0d, the frame is %s",
        what,
        bytes_text(
            frame_bytes, count
        ),
        state_before.crc_error_count,
        state_after.crc_error_count,
        verdict_name(
            verdict
        )
        ));
    check(flags[FLAG_SPI_DROPPED] == (verdict == VERDICT_DROP), $sformatf(
          "%s: %s: FLAGS 0x%02h, the frame is %s",
          what,
          bytes_text(
              frame_bytes, count
          ),
          flags,
          verdict_name(
              verdict
          )
          ));
    check(flags2[FLAG2_SPI_CRC_ERROR] == (verdict == VERDICT_CRC_ERROR), $sformatf(
          "%s: %s: FLAGS2 0x%02h, the frame is %s",
          what,
          bytes_text(
              frame_bytes, count
          ),
          flags2,
          verdict_name(
              verdict
          )
          ));
    if (verdict == VERDICT_DROP) drop_verdicts++;
    else crc_error_verdicts++;
  endtask

  // A good frame: applied, the shadow reads the data back, and the commit that follows is
  // accepted or refused by the specification's rules
  task automatic send_good(input logic [ADDR_W-1:0] addr, input logic [7:0] data[$]);
    logic [7:0] frame_bytes[$];
    state_t state_before;
    state_t state_after;
    bit committed;
    bit correct;
    bit legal;
    logic [7:0] flags;
    build_frame(addr, data, frame_bytes);
    check(verdict_of(frame_bytes, frame_bytes.size()) == VERDICT_APPLY, $sformatf(
          "the model applies %s", bytes_text(frame_bytes, frame_bytes.size())));
    clear_flags();
    read_state(state_before);
    send_bytes(frame_bytes, frame_bytes.size());
    good_frames++;
    wait_commit(committed);
    check(committed, $sformatf("commit after %s", bytes_text(frame_bytes, frame_bytes.size())));
    read_state(state_after);
    correct = (state_after.drop_count == state_before.drop_count) &&
        (state_after.crc_error_count == state_before.crc_error_count);
    foreach (data[i]) begin
      if (reg_of(state_after, addr + ADDR_W'(i)) != read_back(addr + ADDR_W'(i), data[i])) begin
        correct = 1'b0;
      end
    end
    check(correct, $sformatf(
          "good frame %s: data read back and no drop or CRC error counted",
          bytes_text(
              frame_bytes, frame_bytes.size()
          )
          ));
    if (correct) good_applied++;
    // A frame on IRQ_MASK2 alone leaves the shadow as it is, and no commit follows
    if (addr + ADDR_W'(data.size()) > ADDR_SHADOW_PRESCALER) begin
      legal = shadow_legal(state_after);
      flags = reg_of(state_after, ADDR_FLAGS);
      commits_checked++;
      check((flags[FLAG_CONFIG_COMMITTED] == legal) && (flags[FLAG_CONFIG_REFUSED] == !legal),
            $sformatf(
            "FLAGS 0x%02h after the commit of a %s shadow set", flags, legal ? "legal" : "refused"
            ));
    end
  endtask

  // One frame, sent cut at every byte boundary from the empty frame to the byte before its CRC;
  // then, for every cut from the second data byte on, the frame again with the last byte kept
  // set to the CRC of the bytes before it, cut there
  task automatic truncation_round();
    state_t now;
    logic [ADDR_W-1:0] addr;
    int len;
    logic [7:0] data[$];
    logic [7:0] frame_bytes[$];
    bit applied;
    read_state(now);
    random_target(addr, len);
    data.delete();
    for (int i = 0; i < len; i++) data.push_back(changed_value(now, addr + ADDR_W'(i)));
    build_frame(addr, data, frame_bytes);
    for (int count = 0; count < frame_bytes.size(); count++) begin
      send_refused(frame_bytes, count, $sformatf("cut after %0d bytes", count), applied);
      truncated_frames++;
      if (applied) truncated_applied++;
    end
    // A zero residue: byte count - 1 equals the CRC of the bytes before it
    for (int count = 3; count < frame_bytes.size(); count++) begin
      logic [7:0] crafted[$];
      crafted = frame_bytes;
      crafted[count-1] = crc_of(crafted, count - 1);
      send_refused(crafted, count, $sformatf("zero residue, cut after %0d bytes", count), applied);
      truncated_frames++;
      zero_residue_frames++;
      if (applied) truncated_applied++;
    end
  endtask

  // CMD, LEN with LEN equal to the CRC of CMD: a zero residue after two bytes
  task automatic zero_residue_header();
    logic [7:0] frame_bytes[$];
    bit applied;
    for (int i = 0; i < ZERO_RESIDUE_CMD_ADDRS; i++) begin
      frame_bytes.delete();
      frame_bytes.push_back(CMD_WRITE | 8'(ZERO_RESIDUE_CMD_ADDR[i]));
      frame_bytes.push_back(crc_of(frame_bytes, 1));
      send_refused(frame_bytes, 2, "zero residue after CMD and LEN", applied);
      truncated_frames++;
      zero_residue_frames++;
      if (applied) truncated_applied++;
    end
  endtask

  // Whole frames that are wrong: one flipped bit (not the write bit), LEN out of range or not
  // matching with a good CRC, and a frame one byte too long with a zero residue
  task automatic bad_round();
    state_t now;
    logic [ADDR_W-1:0] addr;
    int len;
    logic [7:0] data[$];
    logic [7:0] frame_bytes[$];
    logic [7:0] wrong[$];
    bit applied;
    read_state(now);
    random_target(addr, len);
    data.delete();
    for (int i = 0; i < len; i++) data.push_back(changed_value(now, addr + ADDR_W'(i)));
    build_frame(addr, data, frame_bytes);
    for (int i = 0; i < BAD_CRC_FRAMES; i++) begin
      int flip;
      wrong = frame_bytes;
      flip = $urandom_range(BYTE_BITS * frame_bytes.size() - 1, 1);
      wrong[flip/BYTE_BITS][BYTE_BITS-1-flip%BYTE_BITS] = !wrong[flip/BYTE_BITS][BYTE_BITS-1-flip%BYTE_BITS];
      send_refused(wrong, wrong.size(), $sformatf("bit %0d flipped", flip), applied);
      bad_frames++;
      if (applied) bad_applied++;
    end
    // LEN 0, LEN above the limit, LEN one more than the data, each with its CRC made good
    for (int kind = 0; kind < 3; kind++) begin
      wrong = frame_bytes;
      case (kind)
        0: wrong[1] = 8'h00;
        1: wrong[1] = 8'($urandom_range(255, DEFAULT_SPI_MAX_BYTES + 1));
        default: wrong[1] = 8'(len + 1);
      endcase
      wrong[wrong.size()-1] = crc_of(wrong, wrong.size() - 1);
      send_refused(wrong, wrong.size(), $sformatf("LEN 0x%02h", wrong[1]), applied);
      bad_frames++;
      if (applied) bad_applied++;
    end
    // A zero byte after the CRC keeps the residue at 0: one byte more than LEN + 2
    wrong = frame_bytes;
    wrong.push_back(8'h00);
    send_refused(wrong, wrong.size(), "one byte after the CRC", applied);
    bad_frames++;
    if (applied) bad_applied++;
  endtask

  task automatic good_round();
    logic [ADDR_W-1:0] addr;
    int len;
    logic [7:0] data[$];
    random_target(addr, len);
    data.delete();
    for (int i = 0; i < len; i++) data.push_back(field_value(addr + ADDR_W'(i)));
    send_good(addr, data);
  endtask

  // Reset, then CRC frames on: the frame that sets SPI_CRC_EN is plain, the next ones carry CRC
  task automatic start_node();
    logic [7:0] control;
    @(negedge clk);
    rst_n = 1'b0;
    u_harness.set_crc_frames(1'b0);
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CLOCKS) @(negedge clk);
    u_harness.write_reg(ADDR_CONTROL, CONTROL_CRC);
    u_harness.set_crc_frames(1'b1);
    u_harness.read_reg(ADDR_CONTROL, control);
    check(control == CONTROL_CRC, $sformatf("CONTROL 0x%02h after SPI_CRC_EN", control));
  endtask

  initial begin
    // In reset from the first clock: the flops start from random values
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_harness.u_spi.set_seed(seed);
    errors = 0;
    cases = 0;
    truncated_frames = 0;
    truncated_applied = 0;
    zero_residue_frames = 0;
    crc_error_verdicts = 0;
    drop_verdicts = 0;
    good_frames = 0;
    good_applied = 0;
    bad_frames = 0;
    bad_applied = 0;
    commits_checked = 0;
    start_node();
    for (int round = 0; round < ROUNDS; round++) begin
      // Reset in operation: the node starts again with CRC off and plain frames
      if (round == RESET_ROUND) start_node();
      clear_counters();
      good_round();
      truncation_round();
      if (round == 0) zero_residue_header();
      good_round();
      bad_round();
    end
    cases += u_harness.crc_reads_checked;
    errors += u_harness.crc_read_failures;
    $write("FIGURE tb_top_spi_crc truncated_frames_applied=%0d target=0 ", truncated_applied);
    $display("truncated_frames=%0d zero_residue=%0d (cut at every byte boundary)",
             truncated_frames, zero_residue_frames);
    $write("FIGURE tb_top_spi_crc bad_frames_applied=%0d target=0 bad_frames=%0d ", bad_applied,
           bad_frames);
    $display("(flipped bit, LEN out of range or off by one, byte after the CRC)");
    $write("FIGURE tb_top_spi_crc good_frames_applied=%0d of %0d commits_checked=%0d ",
           good_applied, good_frames, commits_checked);
    $display("refusals_counted=%0d dropped + %0d CRC errors crc_reads_checked=%0d", drop_verdicts,
             crc_error_verdicts, u_harness.crc_reads_checked);
    check(truncated_frames > 0, "truncated frames sent");
    check(good_applied == good_frames, "every good frame applied");
    $display("RESULT tb_top_spi_crc cases=%0d errors=%0d", cases, errors);
    if (errors == 0) $finish;
    else $fatal(1, "tb_top_spi_crc failed");
  end

  // Assertions: nothing is sent, so the node never drives the bus
  a_can_tx_recessive :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.can_tx)
  else $error("o_can_tx dominant with nothing to send");

endmodule
