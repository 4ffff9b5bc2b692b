// Unit test of olive_bsp_tx_frame: the two-deep queue on valid/ready, the serializer's bit at each
// field and index, retry after loss and error, single-shot, abort in every phase, one status per
// request in request order; a cycle model of the specification checks every clock.
`timescale 1ns / 1ps
module tb_bsp_tx_frame;
  import olive_bsp_pkg::*;
  import olive_bsp_unit_frames_pkg::*;

  localparam time HALF_PERIOD = 12.5ns;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int RANDOM_CLOCKS = 200000;
  localparam int PER_MILLE = 1000;
  localparam int RESET_PER_MILLE = 1;

  typedef enum int {
    END_NONE,
    END_DONE,
    END_LOST,
    END_ERROR
  } attempt_end_e;

  logic clk;
  logic rst_n;
  logic single_shot;
  logic tx_valid;
  logic tx_ready;
  frame_t tx_frame;
  logic tx_abort;
  logic status_valid;
  logic [1:0] status;
  logic pending;
  logic [4:0] field;
  logic [INDEX_W-1:0] index;
  logic field_bit;
  logic start;
  logic done;
  logic lost;
  logic attempt_error;

  olive_bsp_tx_frame dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_single_shot(single_shot),
      .i_tx_valid(tx_valid),
      .o_tx_ready(tx_ready),
      .i_tx_frame(tx_frame),
      .i_tx_abort(tx_abort),
      .o_tx_status_valid(status_valid),
      .o_tx_status(status),
      .o_pending(pending),
      .i_field(field),
      .i_index(index),
      .o_bit(field_bit),
      .i_start(start),
      .i_done(done),
      .i_lost(lost),
      .i_error(attempt_error)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int cases;
  int errors;
  int status_counts[4];
  int accepted;
  int finished;

  // Cycle model: holding and active records, abort marks, on-bus flag, status register
  bit model_known;
  bit hold_valid;
  frame_t hold_record;
  bit hold_mark;
  int hold_tag;
  bit active_valid;
  frame_t active_record;
  bit active_mark;
  bit active_on_bus;
  int active_tag;
  bit status_valid_r;
  tx_status_e status_r;
  // A lost or failed attempt of a marked request under single-shot: the specification's table
  // gives both a single-shot status and the abort status; either is accepted there
  bit status_either;
  tx_status_e status_alternative;
  int next_tag;
  int expected_status_tag;
  int status_tag_r;

  function automatic void check(bit condition, string what);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // The active record's bit at a position, from the specification's field table
  function automatic logic expected_bit(input frame_t frame, input field_e position,
                                        input int bit_index);
    case (position)
      FLD_SOF: return DOMINANT;
      FLD_ID_A: return frame.id[ID_W-1-bit_index];
      FLD_SRR_RTR: return frame.ide ? RECESSIVE : frame.rtr;
      FLD_IDE: return frame.ide;
      FLD_ID_B: return frame.id[EXT_ID_W-1-bit_index];
      FLD_RTR: return frame.rtr;
      FLD_R1: return DOMINANT;
      FLD_R0: return DOMINANT;
      FLD_DLC: return frame.dlc[DLC_W-1-bit_index];
      FLD_DATA: return frame.data[bit_index/BYTE_W][BYTE_W-1-(bit_index%BYTE_W)];
      default: return RECESSIVE;
    endcase
  endfunction

  // A position the protocol could ask for with this record
  function automatic void random_position(input frame_t frame, output field_e position,
                                          output int bit_index);
    int bytes;
    position = field_e'($urandom_range(FLD_BUS_OFF));
    bytes = data_bytes(frame);
    case (position)
      FLD_ID_A: bit_index = $urandom_range(BASE_ID_W - 1);
      FLD_ID_B: bit_index = $urandom_range(EXT_ID_W - 1);
      FLD_DLC:  bit_index = $urandom_range(DLC_W - 1);
      FLD_DATA: begin
        if (bytes == 0) position = FLD_CRC;
        bit_index = (bytes == 0) ? 0 : $urandom_range(BYTE_W * bytes - 1);
      end
      FLD_CRC:  bit_index = $urandom_range(CRC_W - 1);
      FLD_EOF:  bit_index = $urandom_range(EOF_BITS - 1);
      default:  bit_index = 0;
    endcase
    if (!frame.ide && position inside {FLD_ID_B, FLD_RTR, FLD_R1}) position = FLD_R0;
  endfunction

  // One clock: drive, compare the outputs with the model, load the model at the edge
  task automatic cycle(input logic valid_now, input frame_t frame_now, input logic abort_now,
                       input attempt_end_e end_now, input logic start_now,
                       input logic single_shot_now, input logic rst_now);
    field_e position;
    int bit_index;
    tx_valid = valid_now;
    tx_frame = frame_now;
    tx_abort = abort_now;
    start = start_now;
    done = (end_now == END_DONE);
    lost = (end_now == END_LOST);
    attempt_error = (end_now == END_ERROR);
    single_shot = single_shot_now;
    rst_n = ~rst_now;
    random_position(active_record, position, bit_index);
    field = position;
    index = INDEX_W'(bit_index);
    #1;
    if (model_known) begin
      check(tx_ready === !hold_valid, $sformatf(
            "o_tx_ready %b, holding full %b", tx_ready, hold_valid));
      check(pending === (active_valid && !active_mark && !active_on_bus), $sformatf(
            "o_pending %b, active %b marked %b on bus %b",
            pending,
            active_valid,
            active_mark,
            active_on_bus
            ));
      check(status_valid === status_valid_r, $sformatf(
            "o_tx_status_valid %b, model %b", status_valid, status_valid_r));
      if (status_valid_r && status_either)
        check(status === status_r || status === status_alternative, $sformatf(
              "o_tx_status %s, expected %s or %s",
              tx_status_e'(status),
              status_r.name(),
              status_alternative.name()
              ));
      else
        check(status === status_r, $sformatf(
              "o_tx_status %s, model %s (valid %b)",
              tx_status_e'(status),
              status_r.name(),
              status_valid_r
              ));
      if (status_valid_r) begin
        check(
            status_tag_r == expected_status_tag, $sformatf(
            "status for request %0d, expected request %0d first", status_tag_r, expected_status_tag
            ));
        expected_status_tag = status_tag_r + 1;
      end
      if (active_valid)
        check(field_bit === expected_bit(active_record, position, bit_index), $sformatf(
              "o_bit %b at %s index %0d, expected %b (record %h)",
              field_bit,
              position.name(),
              bit_index,
              expected_bit(
                  active_record, position, bit_index
              ),
              active_record
              ));
    end
    @(posedge clk);
    if (rst_now) begin
      model_known = 1'b1;
      hold_valid = 1'b0;
      hold_mark = 1'b0;
      active_valid = 1'b0;
      active_mark = 1'b0;
      active_on_bus = 1'b0;
      status_valid_r = 1'b0;
      status_r = TXS_SENT;
      status_either = 1'b0;
      expected_status_tag = next_tag;
    end else if (model_known) begin
      bit accept;
      bit move;
      bit finish;
      bit mark_active;
      bit mark_hold;
      tx_status_e finish_status;
      tx_status_e alternative;
      bit either;
      accept = valid_now && !hold_valid;
      move = hold_valid && !active_valid;
      mark_active = active_mark || abort_now;
      mark_hold = hold_mark || abort_now;
      finish = 1'b0;
      either = 1'b0;
      finish_status = TXS_SENT;
      alternative = TXS_SENT;
      if (active_valid) begin
        if (start_now) begin
          active_on_bus = 1'b1;
        end else if (active_on_bus && end_now != END_NONE) begin
          active_on_bus = 1'b0;
          if (end_now == END_DONE) begin
            finish = 1'b1;
            finish_status = TXS_SENT;
          end else begin
            tx_status_e fail_status;
            fail_status = (end_now == END_LOST) ? TXS_LOST : TXS_ERROR;
            if (mark_active) begin
              finish = 1'b1;
              finish_status = TXS_ABORTED;
              either = single_shot_now;
              alternative = fail_status;
            end else if (single_shot_now) begin
              finish = 1'b1;
              finish_status = fail_status;
            end
          end
        end else if (!active_on_bus && mark_active) begin
          finish = 1'b1;
          finish_status = TXS_ABORTED;
        end
        active_mark = mark_active;
      end
      status_valid_r = finish;
      if (finish) begin
        status_r = finish_status;
        status_either = either;
        status_alternative = alternative;
        status_tag_r = active_tag;
        status_counts[finish_status]++;
        finished++;
        active_valid = 1'b0;
      end
      if (move) begin
        active_valid = 1'b1;
        active_record = hold_record;
        active_mark = mark_hold;
        active_on_bus = 1'b0;
        active_tag = hold_tag;
        hold_valid = 1'b0;
      end else if (hold_valid) begin
        hold_mark = mark_hold;
      end
      if (accept) begin
        hold_valid = 1'b1;
        hold_record = frame_now;
        hold_mark = 1'b0;
        hold_tag = next_tag;
        next_tag++;
        accepted++;
      end
    end
    #1;
  endtask

  // Protocol side as the specification allows it: a start only with o_pending, an end only while
  // the attempt is on the bus, at most one per clock
  task automatic idle_clock();
    cycle(1'b0, random_frame(), 1'b0, END_NONE, 1'b0, single_shot, 1'b0);
  endtask

  task automatic idle_clocks(input int count);
    for (int i = 0; i < count; i++) idle_clock();
  endtask

  task automatic request(input frame_t frame);
    cycle(1'b1, frame, 1'b0, END_NONE, 1'b0, single_shot, 1'b0);
  endtask

  task automatic start_attempt();
    check(pending === 1'b1, "start only with o_pending");
    cycle(1'b0, random_frame(), 1'b0, END_NONE, 1'b1, single_shot, 1'b0);
  endtask

  task automatic end_attempt(input attempt_end_e how);
    cycle(1'b0, random_frame(), 1'b0, how, 1'b0, single_shot, 1'b0);
  endtask

  task automatic abort_now();
    cycle(1'b0, random_frame(), 1'b1, END_NONE, 1'b0, single_shot, 1'b0);
  endtask

  task automatic expect_status(input tx_status_e expected, input string label);
    check(status_valid === 1'b1 && status === expected, $sformatf(
          "%s: status valid %b %s, expected %s",
          label,
          status_valid,
          tx_status_e'(status),
          expected.name()
          ));
  endtask

  task automatic settle();
    idle_clocks(4);
    check(pending === 1'b0 && tx_ready === 1'b1 && !active_valid, "queue empty");
  endtask

  task automatic directed();
    single_shot = 1'b0;
    // Accepted in c: holding in c+1 (ready low), active and pending from c+2
    request(random_frame());
    check(tx_ready === 1'b0 && pending === 1'b0, "c+1: holding full, not yet pending");
    idle_clock();
    check(tx_ready === 1'b1 && pending === 1'b1, "c+2: moved to active, pending");
    // Second request queued while the first is on the bus; retry after loss and error
    start_attempt();
    request(random_frame());
    idle_clocks(2);
    check(tx_ready === 1'b0, "holding full while the active one is on the bus");
    end_attempt(END_LOST);
    check(pending === 1'b1 && status_valid === 1'b0, "lost: retried, no status");
    start_attempt();
    end_attempt(END_ERROR);
    check(pending === 1'b1 && status_valid === 1'b0, "error: retried, no status");
    start_attempt();
    end_attempt(END_DONE);
    expect_status(TXS_SENT, "done");
    idle_clock();
    check(pending === 1'b1, "queued request active two clocks after the finish");
    start_attempt();
    end_attempt(END_DONE);
    expect_status(TXS_SENT, "second done");
    settle();
    // Single-shot: lost and error finish at once
    single_shot = 1'b1;
    for (int k = 0; k < 2; k++) begin
      attempt_end_e how;
      how = (k == 0) ? END_LOST : END_ERROR;
      request(random_frame());
      idle_clock();
      start_attempt();
      end_attempt(how);
      expect_status((how == END_LOST) ? TXS_LOST : TXS_ERROR, "single-shot");
      settle();
    end
    single_shot = 1'b0;
    // Abort while the active request is pending (not on the bus) and one is held: the active one
    // finishes in c (status c+1), the held one moves in at the end of c+1 (status c+3)
    request(random_frame());
    idle_clock();
    request(random_frame());
    abort_now();
    expect_status(TXS_ABORTED, "abort of the pending request");
    idle_clock();
    check(status_valid === 1'b0, "c+2: no status");
    idle_clock();
    expect_status(TXS_ABORTED, "abort of the held request, c+3");
    settle();
    // Abort in the clock of an accept: the new request is not marked
    request(random_frame());
    idle_clock();
    cycle(1'b1, random_frame(), 1'b1, END_NONE, 1'b0, 1'b0, 1'b0);
    expect_status(TXS_ABORTED, "active aborted");
    idle_clocks(2);
    check(pending === 1'b1, "request accepted with the abort is not marked");
    start_attempt();
    end_attempt(END_DONE);
    expect_status(TXS_SENT, "request accepted with the abort sent");
    settle();
    // Abort on the bus: the attempt ends as it would, then the status; done wins
    for (int k = 0; k < 3; k++) begin
      attempt_end_e how;
      how = (k == 0) ? END_DONE : (k == 1) ? END_LOST : END_ERROR;
      request(random_frame());
      idle_clock();
      start_attempt();
      abort_now();
      check(status_valid === 1'b0 && pending === 1'b0, "abort on the bus: no status yet");
      idle_clocks(3);
      end_attempt(how);
      expect_status((how == END_DONE) ? TXS_SENT : TXS_ABORTED, "abort on the bus, attempt end");
      settle();
    end
    // A start in the clock of an abort wins: the request goes on the bus, marked
    request(random_frame());
    idle_clock();
    check(pending === 1'b1, "pending before start with abort");
    cycle(1'b0, random_frame(), 1'b1, END_NONE, 1'b1, 1'b0, 1'b0);
    check(status_valid === 1'b0 && pending === 1'b0, "start with abort: on the bus, no status");
    end_attempt(END_LOST);
    expect_status(TXS_ABORTED, "start with abort, lost");
    settle();
    // Abort while holding only (active on the bus): held one aborted after the active finishes
    request(random_frame());
    idle_clock();
    start_attempt();
    request(random_frame());
    abort_now();
    end_attempt(END_DONE);
    expect_status(TXS_SENT, "active on the bus sent");
    idle_clock();
    idle_clock();
    expect_status(TXS_ABORTED, "held request aborted after the move");
    settle();
  endtask

  // Random traffic under the protocol rules, with random aborts, single-shot and resets
  task automatic random_traffic(input int clocks);
    int valid_per_mille;
    int abort_per_mille;
    for (int clock = 0; clock < clocks; clock++) begin
      attempt_end_e how;
      logic start_now;
      logic valid_now;
      logic abort_in;
      if (clock % 5000 == 0) begin
        valid_per_mille = $urandom_range(PER_MILLE);
        abort_per_mille = $urandom_range(50);
        single_shot = 1'($urandom);
      end
      how = END_NONE;
      start_now = 1'b0;
      if (active_on_bus && $urandom_range(19) == 0) how = attempt_end_e'($urandom_range(3, 1));
      else if (pending === 1'b1 && $urandom_range(3) == 0) start_now = 1'b1;
      valid_now = ($urandom_range(PER_MILLE - 1) < valid_per_mille);
      abort_in  = ($urandom_range(PER_MILLE - 1) < abort_per_mille);
      cycle(valid_now, random_frame(), abort_in, how, start_now, single_shot, $urandom_range(
            PER_MILLE * 10 - 1) < RESET_PER_MILLE);
    end
    // Drain: the protocol finishes whatever is left
    for (int i = 0; i < 400 && (active_valid || hold_valid); i++) begin
      attempt_end_e how;
      how = active_on_bus ? END_DONE : END_NONE;
      cycle(1'b0, random_frame(), 1'b0, how, pending === 1'b1 && !active_on_bus, single_shot, 1'b0);
    end
    settle();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cases = 0;
    errors = 0;
    accepted = 0;
    finished = 0;
    foreach (status_counts[i]) status_counts[i] = 0;
    model_known = 1'b0;
    next_tag = 0;
    expected_status_tag = 0;
    status_tag_r = 0;
    active_record = random_frame();
    single_shot = 1'b0;
    // Random initial state: clocks of random input before the first reset
    for (int i = 0; i < 3; i++)
    cycle(1'($urandom), random_frame(), 1'($urandom), END_NONE, 1'b0, 1'($urandom), 1'b0);
    cycle(1'b0, random_frame(), 1'b0, END_NONE, 1'b0, 1'b0, 1'b1);
    cycle(1'b0, random_frame(), 1'b0, END_NONE, 1'b0, 1'b0, 1'b1);
    check(tx_ready === 1'b1 && status_valid === 1'b0 && status === TXS_SENT && pending === 1'b0,
          "outputs after reset");
    directed();
    // Reset in operation with a request on the bus and one held: both are gone, no status
    request(random_frame());
    idle_clock();
    start_attempt();
    request(random_frame());
    cycle(1'b0, random_frame(), 1'b0, END_NONE, 1'b0, 1'b0, 1'b1);
    idle_clocks(3);
    check(tx_ready === 1'b1 && pending === 1'b0 && status_valid === 1'b0,
          "queue empty after reset");
    random_traffic(RANDOM_CLOCKS);
    $display("FIGURE tb_bsp_tx_frame requests_accepted=%0d statuses=%0d", accepted, finished);
    $display("FIGURE tb_bsp_tx_frame sent=%0d lost=%0d error=%0d aborted=%0d",
             status_counts[TXS_SENT], status_counts[TXS_LOST], status_counts[TXS_ERROR],
             status_counts[TXS_ABORTED]);
    $display("RESULT tb_bsp_tx_frame cases=%0d errors=%0d", cases, errors);
    $finish;
  end

endmodule
