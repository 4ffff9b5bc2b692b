// Unit test of olive_bsp_rx_frame: frames of every format and DLC 0..15 stored from their bus
// bits (stuff bits included), delivery at the validity point, valid/ready with a slow host, overrun
// that keeps the held record, cut frames, reset; a cycle model and a frame scoreboard check it.
`timescale 1ns / 1ps
module tb_bsp_rx_frame;
  import olive_bsp_pkg::*;
  import olive_bsp_unit_frames_pkg::*;

  localparam time HALF_PERIOD = 12.5ns;
  localparam int MAX_PRINTED_ERRORS = 40;
  localparam int MAX_GAP_CLOCKS = 3;
  localparam int RANDOM_FRAMES = 1500;
  localparam int PER_MILLE = 1000;
  localparam int CUT_PER_MILLE = 120;
  localparam int RESET_PER_MILLE = 20;
  localparam int INTERMISSION_STEPS = 3;

  logic clk;
  logic rst_n;
  logic step;
  logic bus_bit;
  logic sof;
  logic store;
  logic [4:0] field;
  logic [INDEX_W-1:0] index;
  logic deliver;
  logic rx_valid;
  logic rx_ready;
  frame_t rx_frame;
  logic rx_overrun;

  olive_bsp_rx_frame dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step(step),
      .i_bit(bus_bit),
      .i_sof(sof),
      .i_store(store),
      .i_field(field),
      .i_index(index),
      .i_deliver(deliver),
      .o_rx_valid(rx_valid),
      .i_rx_ready(rx_ready),
      .o_rx_frame(rx_frame),
      .o_rx_overrun(rx_overrun)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  int cases;
  int errors;
  int delivered;
  int overruns;
  int transfers;
  // Host: percentage of clocks with i_rx_ready high
  int ready_percent;

  // Cycle model: assembly record, output register, valid, overrun strobe
  bit model_known;
  bit assembly_known;
  bit output_known;
  frame_t model_assembly;
  frame_t model_output;
  logic model_valid;
  logic model_overrun;
  // Frame scoreboard: records the bench expects the host to take, in order
  frame_t expected_records[$];
  frame_t pending_record;
  bit pending_set;

  function automatic void check(bit condition, string what);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic void model_store(input field_e position, input int bit_index,
                                      input logic value);
    case (position)
      FLD_ID_A: model_assembly.id[ID_W-1-bit_index] = value;
      FLD_SRR_RTR: model_assembly.rtr = value;
      FLD_IDE: model_assembly.ide = value;
      FLD_ID_B: model_assembly.id[EXT_ID_W-1-bit_index] = value;
      FLD_RTR: model_assembly.rtr = value;
      FLD_DLC: model_assembly.dlc[DLC_W-1-bit_index] = value;
      FLD_DATA: model_assembly.data[bit_index/BYTE_W][BYTE_W-1-(bit_index%BYTE_W)] = value;
      default: ;
    endcase
  endfunction

  task automatic cycle(input logic step_now, input logic bit_value, input logic sof_now,
                       input logic store_now, input field_e position, input int bit_index,
                       input logic deliver_now, input logic rst_now);
    logic ready_now;
    bit   load;
    ready_now = ($urandom_range(99) < ready_percent);
    step = step_now;
    bus_bit = bit_value;
    sof = sof_now;
    store = store_now;
    field = position;
    index = INDEX_W'(bit_index);
    deliver = deliver_now;
    rx_ready = ready_now;
    rst_n = ~rst_now;
    #1;
    if (model_known) begin
      check(rx_valid === model_valid, $sformatf("o_rx_valid %b, model %b", rx_valid, model_valid));
      check(rx_overrun === model_overrun, $sformatf(
            "o_rx_overrun %b, model %b", rx_overrun, model_overrun));
      if (model_valid && output_known)
        check(rx_frame === model_output, $sformatf("o_rx_frame %h, model %h", rx_frame, model_output
              ));
      // Host side: a transfer takes the oldest expected record
      if (rx_valid === 1'b1 && ready_now) begin
        transfers++;
        if (expected_records.size() > 0) begin
          frame_t expected;
          expected = expected_records.pop_front();
          check(rx_frame === expected, $sformatf("host took %h, expected %h", rx_frame, expected));
        end
      end
    end
    @(posedge clk);
    if (rst_now) begin
      model_known = 1'b1;
      assembly_known = 1'b0;
      output_known = 1'b1;
      model_output = '0;
      model_valid = 1'b0;
      model_overrun = 1'b0;
      expected_records = {};
      pending_set = 1'b0;
    end else if (model_known) begin
      load = step_now && deliver_now && (!model_valid || ready_now);
      model_overrun = step_now && deliver_now && model_valid && !ready_now;
      if (model_overrun) overruns++;
      if (load) begin
        model_output = model_assembly;
        output_known = assembly_known;
        delivered++;
        if (pending_set) expected_records.push_back(pending_record);
      end
      pending_set = 1'b0;
      model_valid = load ? 1'b1 : (model_valid && ready_now) ? 1'b0 : model_valid;
      if (step_now && sof_now) begin
        model_assembly = '0;
        assembly_known = 1'b1;
      end
      if (step_now && store_now) model_store(position, bit_index, bit_value);
    end
    #1;
  endtask

  // Position inputs are proto's flops: they hold between steps; the others are random there
  field_e held_field;
  int held_index;

  task automatic bus_step(input logic bit_value, input logic sof_now, input logic store_now,
                          input field_e position, input int bit_index, input logic deliver_now);
    int clocks;
    clocks = $urandom_range(MAX_GAP_CLOCKS);
    for (int i = 0; i < clocks; i++)
      cycle(1'b0, 1'($urandom), 1'($urandom), 1'($urandom), held_field, held_index, 1'($urandom),
            1'b0);
    held_field = position;
    held_index = bit_index;
    cycle(1'b1, bit_value, sof_now, store_now, position, bit_index, deliver_now, 1'b0);
  endtask

  task automatic do_reset(input int clocks);
    for (int i = 0; i < clocks; i++)
      cycle(1'($urandom), 1'($urandom), 1'($urandom), 1'($urandom), held_field, held_index,
            1'($urandom), 1'b1);
  endtask

  // One received frame on the bus: stuff bits are not stored; delivery at EOF index 5. cut_at >= 0
  // ends the frame at that bus bit (an error: no delivery), and the stream goes on to the next.
  task automatic receive_frame(input frame_t frame, input int cut_at);
    bus_bit_t bits[$];
    bus_bit_t bus [$];
    frame_bits(frame, DOMINANT, bits);
    stuffed(bits, bus);
    foreach (bus[i]) begin
      bit frame_bit;
      bit deliver_now;
      if (i == cut_at) break;
      frame_bit   = !bus[i].stuff;
      deliver_now = frame_bit && bus[i].field == FLD_EOF && bus[i].index == EOF_BITS - 2;
      if (deliver_now) begin
        pending_record = received_record(frame);
        pending_set = 1'b1;
      end
      bus_step(bus[i].value, frame_bit && bus[i].field == FLD_SOF,
               frame_bit && bus[i].field inside {[FLD_ID_A : FLD_DATA]}, bus[i].field, bus[i].index,
               deliver_now);
    end
    for (int i = 0; i < INTERMISSION_STEPS; i++)
      bus_step(RECESSIVE, 1'b0, 1'b0, FLD_INTERMISSION, i, 1'b0);
  endtask

  // Lets the host take everything before the next phase
  task automatic drain();
    ready_percent = 100;
    for (int i = 0; i < 4; i++) cycle(1'b0, 1'b1, 1'b0, 1'b0, held_field, held_index, 1'b0, 1'b0);
    check(expected_records.size() == 0, $sformatf(
          "%0d delivered records never reached the host", expected_records.size()));
    expected_records = {};
  endtask

  task automatic every_format();
    frame_t frame;
    ready_percent = 100;
    for (int ide = 0; ide < 2; ide++) begin
      for (int rtr = 0; rtr < 2; rtr++) begin
        for (int dlc = 0; dlc < 16; dlc++) begin
          frame = random_frame();
          frame.ide = 1'(ide);
          frame.rtr = 1'(rtr);
          frame.dlc = DLC_W'(dlc);
          receive_frame(frame, -1);
          check(rx_valid === 1'b1 || expected_records.size() == 0, "delivered frame is valid");
        end
      end
    end
    drain();
  endtask

  // A host that never takes the record: every later frame overruns and the held one stays
  task automatic overrun_keeps_held();
    frame_t first;
    frame_t later;
    int overruns_before;
    drain();
    ready_percent = 0;
    first = random_frame();
    receive_frame(first, -1);
    overruns_before = overruns;
    for (int i = 0; i < 4; i++) begin
      later = random_frame();
      receive_frame(later, -1);
      check(rx_valid === 1'b1 && rx_frame === received_record(first), $sformatf(
            "held record kept through overrun %0d", i));
    end
    check(overruns == overruns_before + 4, $sformatf(
          "%0d overruns for 4 dropped frames", overruns - overruns_before));
    drain();
    // Host takes the record in the very step of the next delivery: the new one is loaded
    ready_percent = 0;
    first = random_frame();
    receive_frame(first, -1);
    later = random_frame();
    begin
      bus_bit_t bits[$];
      bus_bit_t bus [$];
      frame_bits(later, DOMINANT, bits);
      stuffed(bits, bus);
      foreach (bus[i]) begin
        bit frame_bit;
        bit deliver_now;
        frame_bit   = !bus[i].stuff;
        deliver_now = frame_bit && bus[i].field == FLD_EOF && bus[i].index == EOF_BITS - 2;
        if (deliver_now) begin
          pending_record = received_record(later);
          pending_set = 1'b1;
          ready_percent = 100;
        end
        bus_step(bus[i].value, frame_bit && bus[i].field == FLD_SOF,
                 frame_bit && bus[i].field inside {[FLD_ID_A : FLD_DATA]}, bus[i].field,
                 bus[i].index, deliver_now);
        ready_percent = 0;
        if (deliver_now)
          check(rx_overrun === 1'b0 && rx_valid === 1'b1, "take and load in one clock");
      end
    end
    drain();
  endtask

  task automatic random_frames(input int count);
    for (int frame = 0; frame < count; frame++) begin
      frame_t record;
      bus_bit_t bits[$];
      bus_bit_t bus[$];
      int cut_at;
      // Host speed per block of frames; a host that stalls for a block makes overruns
      if (frame % 20 == 0) ready_percent = ($urandom_range(3) == 0) ? 0 : $urandom_range(100);
      record = random_frame();
      frame_bits(record, DOMINANT, bits);
      stuffed(bits, bus);
      cut_at = ($urandom_range(PER_MILLE - 1) < CUT_PER_MILLE) ? $urandom_range(bus.size() - 1) :
          -1;
      if ($urandom_range(PER_MILLE - 1) < RESET_PER_MILLE) begin
        // Reset in operation, in the middle of the frame
        receive_frame(record, $urandom_range(bus.size() - 1));
        do_reset($urandom_range(3, 1));
        expected_records = {};
      end
      receive_frame(record, cut_at);
    end
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cases = 0;
    errors = 0;
    delivered = 0;
    overruns = 0;
    transfers = 0;
    ready_percent = 50;
    model_known = 1'b0;
    assembly_known = 1'b0;
    output_known = 1'b0;
    model_assembly = '0;
    model_output = '0;
    model_valid = 1'b0;
    model_overrun = 1'b0;
    pending_set = 1'b0;
    held_field = FLD_IDLE;
    held_index = 0;
    rst_n = 1'b1;
    // Random initial state: clocks of random input before the first reset
    for (int i = 0; i < 3; i++)
    cycle(1'($urandom), 1'($urandom), 1'($urandom), 1'($urandom), held_field, held_index,
          1'($urandom), 1'b0);
    do_reset(2);
    check(rx_valid === 1'b0 && rx_overrun === 1'b0 && rx_frame === '0, "outputs after reset");
    every_format();
    overrun_keeps_held();
    random_frames(RANDOM_FRAMES);
    $display("FIGURE tb_bsp_rx_frame frames_delivered=%0d host_transfers=%0d overruns=%0d",
             delivered, transfers, overruns);
    check(delivered > 0 && overruns > 0, "deliveries and overruns were reached");
    $display("RESULT tb_bsp_rx_frame cases=%0d errors=%0d", cases, errors);
    $finish;
  end

endmodule
