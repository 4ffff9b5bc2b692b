// Unit test of olive_bsp_proto with olive_bsp_stuff and olive_bsp_crc wired as the specification's
// unit interfaces say; the bench stands in for tx_frame (record bit and pending) and for the bus
// (another node's bits, wired-AND with the unit's, and flips). Directed scenarios from the
// specification: fields of every format, arbitration, errors, flags, overload, modes, bus-off.
`timescale 1ns / 1ps
module tb_bsp_proto;
  import olive_bsp_pkg::*;
  import olive_bsp_unit_frames_pkg::*;

  localparam time HALF_PERIOD = 12.5ns;
  localparam int MAX_PRINTED_ERRORS = 60;
  localparam int MIN_BIT_CLOCKS = 3;
  localparam int MAX_BIT_CLOCKS = 6;
  localparam int ARB_POSITIONS = 32;
  localparam int RANDOM_FRAMES = 150;

  logic clk;
  logic rst_n;
  logic sample_point;
  logic sampled_bit;
  logic listen_only;
  logic loopback;
  logic self_rx;
  logic error_passive;
  logic bus_off;
  logic tx_pending;
  logic tx_field_bit;
  logic tx_bit;
  logic tx_enable;
  logic frame_sof;
  logic stuff_last;
  logic frame_clear;
  logic crc_shift;
  logic [4:0] next_field;
  logic [INDEX_W-1:0] next_index;
  logic [4:0] field;
  logic [INDEX_W-1:0] index;
  logic rx_store;
  logic rx_deliver;
  logic tx_start;
  logic tx_done;
  logic tx_lost;
  logic tx_error;
  logic sof_strobe;
  logic eof_strobe;
  logic arb_lost_valid;
  logic [ARB_POS_W-1:0] arb_lost_pos;
  logic err_valid;
  logic [2:0] err_kind;
  logic err_tx;
  logic [4:0] err_field;
  logic [INDEX_W-1:0] err_index;
  logic fc_valid;
  logic [2:0] fc_kind;
  logic transmitting;
  logic receiving;
  logic idle;
  logic integrated;
  logic error_frame;
  logic stuff_bit;
  logic stuff_error;
  logic next_stuff;
  logic stuff_value;
  logic crc_next_msb;
  logic crc_zero;
  logic [CRC_W-1:0] crc_value;

  olive_bsp_stuff stuff (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step(sample_point),
      .i_bit(sampled_bit),
      .i_sof(frame_sof),
      .i_last(stuff_last),
      .i_clear(frame_clear),
      .o_stuff_bit(stuff_bit),
      .o_stuff_error(stuff_error),
      .o_next_stuff(next_stuff),
      .o_stuff_value(stuff_value)
  );

  olive_bsp_crc crc (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_step(sample_point),
      .i_bit(sampled_bit),
      .i_sof(frame_sof),
      .i_shift(crc_shift),
      .o_crc(crc_value),
      .o_next_msb(crc_next_msb),
      .o_zero(crc_zero)
  );

  olive_bsp_proto dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_sample_point(sample_point),
      .i_sampled_bit(sampled_bit),
      .i_listen_only(listen_only),
      .i_loopback(loopback),
      .i_self_rx(self_rx),
      .i_error_passive(error_passive),
      .i_bus_off(bus_off),
      .i_stuff_bit(stuff_bit),
      .i_stuff_error(stuff_error),
      .i_next_stuff(next_stuff),
      .i_stuff_value(stuff_value),
      .i_crc_next_msb(crc_next_msb),
      .i_crc_zero(crc_zero),
      .i_tx_pending(tx_pending),
      .i_tx_field_bit(tx_field_bit),
      .o_tx_bit(tx_bit),
      .o_tx_enable(tx_enable),
      .o_frame_sof(frame_sof),
      .o_stuff_last(stuff_last),
      .o_frame_clear(frame_clear),
      .o_crc_shift(crc_shift),
      .o_next_field(next_field),
      .o_next_index(next_index),
      .o_field(field),
      .o_index(index),
      .o_rx_store(rx_store),
      .o_rx_deliver(rx_deliver),
      .o_tx_start(tx_start),
      .o_tx_done(tx_done),
      .o_tx_lost(tx_lost),
      .o_tx_error(tx_error),
      .o_sof(sof_strobe),
      .o_eof(eof_strobe),
      .o_arb_lost_valid(arb_lost_valid),
      .o_arb_lost_pos(arb_lost_pos),
      .o_err_valid(err_valid),
      .o_err_kind(err_kind),
      .o_err_tx(err_tx),
      .o_err_field(err_field),
      .o_err_index(err_index),
      .o_fc_valid(fc_valid),
      .o_fc_kind(fc_kind),
      .o_transmitting(transmitting),
      .o_receiving(receiving),
      .o_idle(idle),
      .o_integrated(integrated),
      .o_error_frame(error_frame)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // The bench's transmit path, written from tx_frame's interface: the record bit at the next
  // position, and pending while a request is held and not on the bus
  frame_t tx_record;
  bit tx_request;
  bit tx_on_bus;
  always_comb tx_field_bit = expected_field_bit(tx_record, field_e'(next_field), int'(next_index));

  function automatic logic expected_field_bit(input frame_t frame, input field_e position,
                                              input int bit_index);
    case (position)
      FLD_SOF: return DOMINANT;
      FLD_ID_A: return frame.id[ID_W-1-bit_index%BASE_ID_W];
      FLD_SRR_RTR: return frame.ide ? RECESSIVE : frame.rtr;
      FLD_IDE: return frame.ide;
      FLD_ID_B: return frame.id[EXT_ID_W-1-bit_index%EXT_ID_W];
      FLD_RTR: return frame.rtr;
      FLD_R1: return DOMINANT;
      FLD_R0: return DOMINANT;
      FLD_DLC: return frame.dlc[DLC_W-1-bit_index%DLC_W];
      FLD_DATA: return frame.data[(bit_index/BYTE_W)%DATA_BYTES_MAX][BYTE_W-1-(bit_index%BYTE_W)];
      default: return RECESSIVE;
    endcase
  endfunction

  // What each step did: inputs, position and comb outputs in the step, flops after it
  typedef struct {
    logic sampled;
    logic drive_bit;
    logic drive_enable;
    field_e field;
    int index;
    logic frame_sof;
    logic stuff_last;
    logic frame_clear;
    logic crc_shift;
    logic rx_store;
    logic rx_deliver;
    logic tx_start;
    logic tx_done;
    logic tx_lost;
    logic tx_error;
    logic next_bit;
    logic next_enable;
    logic fc_valid;
    fc_kind_e fc_kind;
    logic err_valid;
    err_kind_e err_kind;
    logic err_tx;
    field_e err_field;
    int err_index;
    logic arb_valid;
    int arb_pos;
    logic sof_strobe;
    logic eof_strobe;
    logic transmitting;
    logic receiving;
    logic idle;
    logic integrated;
    logic error_frame;
  } step_log_t;

  step_log_t steps[$];

  int cases;
  int errors;
  int frames_received;
  int frames_sent;
  int arbitration_checked;
  int error_cases;

  function automatic void check(bit condition, string what);
    cases++;
    if (!condition) begin
      errors++;
      if (errors <= MAX_PRINTED_ERRORS) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // One bit: the unit's drive (loaded in the previous step) wired-AND with the other node's bit,
  // optionally flipped; then the clocks up to the next bit, where no strobe may be high
  task automatic run_bit(input logic other_bit, input bit flip);
    step_log_t entry;
    int bit_clocks;
    entry.drive_bit = tx_bit;
    entry.drive_enable = tx_enable;
    entry.sampled = ((tx_enable ? tx_bit : RECESSIVE) & other_bit) ^ flip;
    sample_point = 1'b1;
    sampled_bit = entry.sampled;
    #1;
    entry.field = field_e'(field);
    entry.index = int'(index);
    entry.frame_sof = frame_sof;
    entry.stuff_last = stuff_last;
    entry.frame_clear = frame_clear;
    entry.crc_shift = crc_shift;
    entry.rx_store = rx_store;
    entry.rx_deliver = rx_deliver;
    entry.tx_start = tx_start;
    entry.tx_done = tx_done;
    entry.tx_lost = tx_lost;
    entry.tx_error = tx_error;
    check($onehot0({tx_start, tx_done, tx_lost, tx_error}), "one attempt strobe per step");
    @(posedge clk);
    #1;
    sample_point = 1'b0;
    sampled_bit = 1'($urandom);
    entry.next_bit = tx_bit;
    entry.next_enable = tx_enable;
    entry.fc_valid = fc_valid;
    entry.fc_kind = fc_kind_e'(fc_kind);
    entry.err_valid = err_valid;
    entry.err_kind = err_kind_e'(err_kind);
    entry.err_tx = err_tx;
    entry.err_field = field_e'(err_field);
    entry.err_index = int'(err_index);
    entry.arb_valid = arb_lost_valid;
    entry.arb_pos = int'(arb_lost_pos);
    entry.sof_strobe = sof_strobe;
    entry.eof_strobe = eof_strobe;
    entry.transmitting = transmitting;
    entry.receiving = receiving;
    entry.idle = idle;
    entry.integrated = integrated;
    entry.error_frame = error_frame;
    steps.push_back(entry);
    // The bench's transmit path at the end of the step
    if (entry.tx_start) tx_on_bus = 1'b1;
    if (entry.tx_done) begin
      tx_on_bus  = 1'b0;
      tx_request = 1'b0;
    end
    if (entry.tx_lost || entry.tx_error) tx_on_bus = 1'b0;
    tx_pending = tx_request && !tx_on_bus;
    bit_clocks = $urandom_range(MAX_BIT_CLOCKS, MIN_BIT_CLOCKS);
    for (int i = 1; i < bit_clocks; i++) begin
      @(posedge clk);
      #1;
      check(!(fc_valid || err_valid || arb_lost_valid || sof_strobe || eof_strobe), $sformatf(
            "strobe outside the clock after a step (fc %b err %b arb %b sof %b eof %b)",
            fc_valid,
            err_valid,
            arb_lost_valid,
            sof_strobe,
            eof_strobe
            ));
      check(tx_bit === entry.next_bit && tx_enable === entry.next_enable,
            "next bit held between steps");
    end
  endtask

  task automatic run_bits(input logic other_bits[$]);
    foreach (other_bits[i]) run_bit(other_bits[i], 1'b0);
  endtask

  task automatic recessive_bits(input int count);
    for (int i = 0; i < count; i++) run_bit(RECESSIVE, 1'b0);
  endtask

  task automatic reset_unit();
    sample_point = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    tx_request = 1'b0;
    tx_on_bus = 1'b0;
    tx_pending = 1'b0;
    check(tx_bit === RECESSIVE && tx_enable === 1'b0 && integrated === 1'b0 && idle === 1'b0,
          "outputs after reset");
  endtask

  // Events of the steps from first on: (step offset, kind) pairs as text, for comparison
  function automatic string event_list(input int first);
    string text;
    text = "";
    for (int i = first; i < steps.size(); i++)
    if (steps[i].fc_valid) text = {text, $sformatf("%0d:%s ", i - first, steps[i].fc_kind.name())};
    return text;
  endfunction

  function automatic string expected_events(input int offsets[$], input fc_kind_e kinds[$]);
    string text;
    text = "";
    foreach (offsets[i]) text = {text, $sformatf("%0d:%s ", offsets[i], kinds[i].name())};
    return text;
  endfunction

  // The error-code capture of a step: valid, with the expected kind, direction and position
  function automatic void check_capture(input string label, input step_log_t entry,
                                        input err_kind_e kind, input bit tx, input field_e field,
                                        input int index);
    check(
        entry.err_valid && entry.err_kind == kind && entry.err_tx == tx &&
          entry.err_field == field && entry.err_index == index,
        $sformatf(
        "%s: capture %b %s tx %b at %s %0d, expected %s tx %b at %s %0d",
        label,
        entry.err_valid,
        entry.err_kind.name(),
        entry.err_tx,
        entry.err_field.name(),
        entry.err_index,
        kind.name(),
        tx,
        field.name(),
        index
        ));
  endfunction

  // The host offers a record; the unit sees it pending unless an attempt is on the bus
  task automatic request_frame(input frame_t frame);
    tx_record  = frame;
    tx_request = 1'b1;
    tx_pending = !tx_on_bus;
  endtask

  // The host withdraws its request (no retry), as a single-shot host would see it end
  task automatic withdraw_request();
    tx_request = 1'b0;
    tx_pending = 1'b0;
  endtask

  // From idle: request the frame, run the idle bit in which the unit decides to start, check the
  // start; first is the step index of SOF
  task automatic start_attempt(input frame_t frame, input bit passive, input string label,
                               output int first);
    error_passive = passive;
    request_frame(frame);
    run_bit(RECESSIVE, 1'b0);
    check(steps[$].tx_start === 1'b1, $sformatf("%s: start", label));
    first = steps.size();
  endtask

  task automatic integrate_and_idle();
    int first;
    first = steps.size();
    recessive_bits(INTEGRATION_BITS);
    for (int i = 0; i < INTEGRATION_BITS - 1; i++) begin
      check(
          !steps[first+i].integrated && steps[first+i].field == FLD_INTEGRATE &&
            steps[first+i].index == i,
          $sformatf(
          "integration bit %0d: integrated %b at %s %0d",
          i,
          steps[first+i].integrated,
          steps[first+i].field.name(),
          steps[first+i].index
          ));
    end
    check(steps[first+INTEGRATION_BITS-1].integrated && steps[first+INTEGRATION_BITS-1].idle,
          "integrated and idle after the eleventh recessive bit");
  endtask

  // Another node's frame, stuffed, with a recessive ACK slot (its own), then intermission
  function automatic void other_frame(input frame_t frame, output bus_bit_t bus[$]);
    bus_bit_t bits[$];
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
  endfunction

  task automatic receive_frame(input frame_t frame, input string label);
    bus_bit_t bus[$];
    int first;
    int offsets[$];
    fc_kind_e kinds[$];
    other_frame(frame, bus);
    first = steps.size();
    foreach (bus[i]) run_bit(bus[i].value, 1'b0);
    recessive_bits(INTERMISSION_BITS + 1);
    check(steps[first].frame_sof && steps[first].sof_strobe, $sformatf("%s: SOF", label));
    foreach (bus[i]) begin
      step_log_t entry;
      bit frame_bit;
      entry = steps[first+i];
      frame_bit = !bus[i].stuff;
      if (i > 0)
        check(entry.field == bus[i].field && entry.index == bus[i].index, $sformatf(
              "%s: bit %0d at %s %0d, expected %s %0d",
              label,
              i,
              entry.field.name(),
              entry.index,
              bus[i].field.name(),
              bus[i].index
              ));
      check(entry.rx_store === (frame_bit && bus[i].field inside {[FLD_ID_A : FLD_DATA]}),
            $sformatf(
            "%s: o_rx_store %b at bit %0d (%s)", label, entry.rx_store, i, bus[i].field.name()));
      check(entry.crc_shift === (frame_bit && bus[i].field inside {[FLD_SOF : FLD_CRC]}), $sformatf(
            "%s: o_crc_shift %b at bit %0d (%s)", label, entry.crc_shift, i, bus[i].field.name()));
      check(
          entry.stuff_last === (frame_bit && bus[i].field == FLD_CRC && bus[i].index == CRC_W - 1),
          $sformatf("%s: o_stuff_last %b at bit %0d", label, entry.stuff_last, i));
      check(
          entry.rx_deliver === (frame_bit && bus[i].field == FLD_EOF &&
                                  bus[i].index == EOF_BITS - 2),
          $sformatf("%s: o_rx_deliver %b at bit %0d", label, entry.rx_deliver, i));
      check(
          entry.eof_strobe === (frame_bit && bus[i].field == FLD_EOF &&
                                  bus[i].index == EOF_BITS - 1),
          $sformatf("%s: o_eof %b at bit %0d", label, entry.eof_strobe, i));
      check(!entry.err_valid && !entry.frame_clear, $sformatf(
            "%s: error %s at bit %0d (%s %0d)",
            label,
            entry.err_kind.name(),
            i,
            entry.field.name(),
            entry.index
            ));
      if (bus[i].field == FLD_ACK_SLOT && frame_bit)
        check(
            entry.drive_enable === (listen_only ? 1'b0 : 1'b1) &&
              (listen_only || entry.drive_bit === DOMINANT),
            $sformatf("%s: ACK drive %b enable %b", label, entry.drive_bit, entry.drive_enable));
      else
        check(entry.drive_enable === 1'b0, $sformatf(
              "%s: receiver drives at bit %0d (%s)", label, i, bus[i].field.name()));
      if (i > 0 && i < bus.size() - 1)
        check(entry.receiving === 1'b1 && entry.transmitting === 1'b0, $sformatf(
              "%s: receiving level at bit %0d", label, i));
      if (frame_bit && bus[i].field == FLD_ACK_SLOT && !listen_only) begin
        offsets.push_back(i);
        kinds.push_back(FC_RX_SUCCESS);
      end
    end
    for (int i = 0; i < INTERMISSION_BITS; i++)
      check(
          steps[first+bus.size()+i].field == FLD_INTERMISSION &&
            steps[first+bus.size()+i].index == i,
          $sformatf(
          "%s: intermission bit %0d at %s", label, i, steps[first+bus.size()+i].field.name()));
    check(steps[$].idle, $sformatf("%s: idle after intermission", label));
    check(
        event_list(first) == expected_events(offsets, kinds), $sformatf(
        "%s: events '%s', expected '%s'", label, event_list(first), expected_events(offsets, kinds)
        ));
    frames_received++;
  endtask

  // The unit transmits: the other node only ACKs (unless no_ack). Returns the step of SOF.
  task automatic transmit_frame(input frame_t frame, input bit no_ack, input string label,
                                output int sof_step);
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    int waited;
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    request_frame(frame);
    waited = 0;
    while (!(tx_enable === 1'b1 && tx_bit === DOMINANT) && waited < 40) begin
      run_bit(RECESSIVE, 1'b0);
      waited++;
    end
    check(waited < 40, $sformatf("%s: no SOF", label));
    check(steps[$].tx_start === 1'b1, $sformatf("%s: o_tx_start in the step before SOF", label));
    sof_step = steps.size();
    foreach (bus[i])
      run_bit((bus[i].field == FLD_ACK_SLOT && !bus[i].stuff && !no_ack) ? DOMINANT : RECESSIVE,
              1'b0);
    foreach (bus[i]) begin
      step_log_t entry;
      entry = steps[sof_step+i];
      check(entry.drive_enable === 1'b1 && entry.drive_bit === bus[i].value, $sformatf(
            "%s: sent %b (enable %b) at bit %0d (%s %0d), expected %b",
            label,
            entry.drive_bit,
            entry.drive_enable,
            i,
            bus[i].field.name(),
            bus[i].index,
            bus[i].value
            ));
      check(entry.field == bus[i].field && entry.index == bus[i].index, $sformatf(
            "%s: bit %0d at %s %0d, expected %s %0d",
            label,
            i,
            entry.field.name(),
            entry.index,
            bus[i].field.name(),
            bus[i].index
            ));
      if (!no_ack || loopback) begin
        check(!entry.err_valid, $sformatf("%s: error %s at bit %0d", label, entry.err_kind.name(), i
              ));
        check(entry.tx_done === (i == bus.size() - 1), $sformatf(
              "%s: o_tx_done %b at bit %0d", label, entry.tx_done, i));
        check(entry.rx_deliver === ((loopback || self_rx) && i == bus.size() - 1), $sformatf(
              "%s: o_rx_deliver %b at bit %0d", label, entry.rx_deliver, i));
        check(
            entry.fc_valid === (i == bus.size() - 1) &&
              (!entry.fc_valid || entry.fc_kind == FC_TX_SUCCESS),
            $sformatf("%s: event %b %s at bit %0d", label, entry.fc_valid, entry.fc_kind.name(), i
            ));
      end
      if (i < bus.size() - 1)
        check(entry.transmitting === 1'b1, $sformatf("%s: transmitting at bit %0d", label, i));
    end
    frames_sent++;
  endtask

  task automatic every_format();
    frame_t frame;
    int sof_step;
    for (int ide = 0; ide < 2; ide++) begin
      for (int rtr = 0; rtr < 2; rtr++) begin
        for (int dlc = 0; dlc < 16; dlc++) begin
          frame = random_frame();
          frame.ide = 1'(ide);
          frame.rtr = 1'(rtr);
          frame.dlc = DLC_W'(dlc);
          receive_frame(frame, $sformatf("receive ide %0d rtr %0d dlc %0d", ide, rtr, dlc));
          transmit_frame(frame, 1'b0, $sformatf("send ide %0d rtr %0d dlc %0d", ide, rtr, dlc),
                         sof_step);
          recessive_bits(INTERMISSION_BITS + 1);
          check(steps[$].idle, "idle after the sent frame");
        end
      end
    end
  endtask

  // Queued frames leave with three intermission bits between the last EOF bit and SOF
  task automatic back_to_back();
    int first_sof;
    int second_sof;
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    frame_t frame;
    frame = random_frame();
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    transmit_frame(frame, 1'b0, "back-to-back first", first_sof);
    transmit_frame(random_frame(), 1'b0, "back-to-back second", second_sof);
    $display("FIGURE tb_bsp_proto back_to_back_recessive_bits=%0d target=%0d",
             second_sof - (first_sof + bus.size()), INTERMISSION_BITS);
    check(second_sof - (first_sof + bus.size()) == INTERMISSION_BITS, "back-to-back gap");
    recessive_bits(INTERMISSION_BITS + 1);
  endtask

  // Arbitration bits of a frame in bus order: position 0 .. 10 ID_A, 11, 12, 13 .. 30, 31
  function automatic void arbitration_pair(input int position, output frame_t own,
                                           output frame_t other);
    own   = random_frame();
    other = random_frame();
    if (position <= 10) begin
      for (int k = 0; k < position; k++) other.id[ID_W-1-k] = own.id[ID_W-1-k];
      own.id[ID_W-1-position]   = RECESSIVE;
      other.id[ID_W-1-position] = DOMINANT;
    end else if (position == 11) begin
      // Base remote against base data, or extended (SRR) against base data
      other.id[ID_W-1:EXT_ID_W] = own.id[ID_W-1:EXT_ID_W];
      other.ide = 1'b0;
      other.rtr = 1'b0;
      if (own.ide == 1'b0) own.rtr = 1'b1;
    end else if (position == 12) begin
      // Extended against base remote
      other.id[ID_W-1:EXT_ID_W] = own.id[ID_W-1:EXT_ID_W];
      own.ide = 1'b1;
      other.ide = 1'b0;
      other.rtr = 1'b1;
    end else begin
      own.ide   = 1'b1;
      other.ide = 1'b1;
      if (position <= 30) begin
        for (int k = 0; k < BASE_ID_W + position - 13; k++) other.id[ID_W-1-k] = own.id[ID_W-1-k];
        own.id[EXT_ID_W-1-(position-13)]   = RECESSIVE;
        other.id[EXT_ID_W-1-(position-13)] = DOMINANT;
      end else begin
        other.id  = own.id;
        own.rtr   = 1'b1;
        other.rtr = 1'b0;
      end
    end
  endfunction

  // The unit contends with another node and loses at the position; it receives the other frame,
  // ACKs it, and retries at once after intermission
  task automatic arbitration_loss(input int position);
    frame_t own;
    frame_t other;
    bus_bit_t bus[$];
    int first;
    int lost_step;
    string label;
    int retry_sof;
    label = $sformatf("arbitration position %0d", position);
    arbitration_pair(position, own, other);
    other_frame(other, bus);
    request_frame(own);
    // Both start from idle: the unit sends SOF after a recessive idle bit, the other node at once
    run_bit(RECESSIVE, 1'b0);
    check(steps[$].tx_start === 1'b1, $sformatf("%s: start", label));
    first = steps.size();
    foreach (bus[i]) run_bit(bus[i].value, 1'b0);
    lost_step = -1;
    foreach (bus[i]) if (steps[first+i].tx_lost && lost_step < 0) lost_step = i;
    check(lost_step >= 0, $sformatf("%s: no loss", label));
    if (lost_step >= 0) begin
      step_log_t entry;
      entry = steps[first+lost_step];
      check(!bus[lost_step].stuff && (lost_step == 0 ? 0 : 1), $sformatf(
            "%s: lost on a stuff bit", label));
      check(entry.arb_valid && entry.arb_pos == position, $sformatf(
            "%s: captured position %0d (valid %b) at %s %0d",
            label,
            entry.arb_pos,
            entry.arb_valid,
            entry.field.name(),
            entry.index
            ));
      check(entry.next_enable === 1'b0 && !entry.err_valid, $sformatf(
            "%s: after the loss enable %b, error %b", label, entry.next_enable, entry.err_valid));
      for (int i = lost_step + 1; i < bus.size(); i++) begin
        if (bus[i].field == FLD_ACK_SLOT && !bus[i].stuff)
          check(steps[first+i].drive_enable && steps[first+i].drive_bit == DOMINANT, $sformatf(
                "%s: no ACK after the loss", label));
        else
          check(!steps[first+i].drive_enable, $sformatf(
                "%s: drives after the loss at bit %0d", label, i));
        check(!steps[first+i].err_valid, $sformatf("%s: error after the loss", label));
        if (bus[i].field == FLD_EOF && bus[i].index == EOF_BITS - 2)
          check(steps[first+i].rx_deliver, $sformatf("%s: the winner's frame not delivered", label
                ));
      end
    end
    // The retry leaves after the three intermission bits
    transmit_frame(own, 1'b0, $sformatf("%s retry", label), retry_sof);
    check(retry_sof - (first + bus.size()) == INTERMISSION_BITS, $sformatf(
          "%s: retry after %0d recessive bits", label, retry_sof - (first + bus.size())));
    recessive_bits(INTERMISSION_BITS + 1);
    arbitration_checked++;
  endtask

  // Error flag, wait and delimiter after an error detected in step error_step (absolute): active
  // flag of six dominant bits (passive: recessive), then recessive until a recessive bit, seven
  // delimiter bits, intermission. The other node stays recessive.
  task automatic check_error_frame(input int error_step, input bit passive, input string label);
    int flag_first;
    flag_first = error_step + 1;
    for (int i = 0; i < FLAG_BITS; i++) begin
      step_log_t entry;
      entry = steps[flag_first+i];
      if (passive)
        check(entry.drive_enable === 1'b0, $sformatf("%s: passive flag bit %0d driven", label, i));
      else
        check(entry.drive_enable === 1'b1 && entry.drive_bit === DOMINANT, $sformatf(
              "%s: active flag bit %0d sent %b enable %b",
              label,
              i,
              entry.drive_bit,
              entry.drive_enable
              ));
      check(entry.field == FLD_ERR_FLAG && entry.error_frame, $sformatf(
            "%s: flag bit %0d at %s", label, i, entry.field.name()));
    end
    // With a recessive bus the first bit after the flag ends the wait; then delimiter 0 .. 6
    check(steps[flag_first+FLAG_BITS].field == FLD_ERR_WAIT, $sformatf(
          "%s: wait after the flag at %s", label, steps[flag_first+FLAG_BITS].field.name()));
    for (int i = 0; i < DELIM_BITS - 1; i++)
      check(
          steps[flag_first+FLAG_BITS+1+i].field == FLD_ERR_DELIM &&
            steps[flag_first+FLAG_BITS+1+i].index == i,
          $sformatf(
          "%s: delimiter bit %0d at %s %0d",
          label,
          i + 2,
          steps[flag_first+FLAG_BITS+1+i].field.name(),
          steps[flag_first+FLAG_BITS+1+i].index
          ));
    check(steps[flag_first+FLAG_BITS+DELIM_BITS].field == FLD_INTERMISSION, $sformatf(
          "%s: intermission after the delimiter", label));
  endtask

  // After a transmitter's error at step error_step: its error frame, the suspend of an
  // error-passive former transmitter (eight bits before idle), idle again
  task automatic finish_error_attempt(input int error_step, input bit passive, input string label);
    check_error_frame(error_step, passive, label);
    recessive_bits(passive ? SUSPEND_BITS + 1 : 1);
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_passive = 1'b0;
    error_cases++;
  endtask

  // Error expected at bus bit error_at of the unit's transmitted frame when it is flipped. A
  // recessive arbitration bit overwritten is a loss; a recessive stuff bit overwritten is the
  // stuff error without an event only in front of an identifier, SRR or RTR bit (a stuff bit
  // names the frame bit after it): a base frame's IDE follows RTR, so its stuff bit is a bit error.
  function automatic err_kind_e transmit_flip_kind(input bus_bit_t bus[$], input int at);
    bit arbitration;
    bit before_rtr;
    arbitration = bus[at].field inside {FLD_ID_A, FLD_SRR_RTR, FLD_IDE, FLD_ID_B, FLD_RTR};
    before_rtr  = bus[at].field inside {FLD_ID_A, FLD_SRR_RTR, FLD_ID_B, FLD_RTR};
    if (bus[at].value == RECESSIVE) begin
      if (bus[at].stuff && before_rtr) return ERR_STUFF;
      if (!bus[at].stuff && arbitration) return ERR_NONE;
    end
    return ERR_BIT;
  endfunction

  // Bit errors (and the arbitration stuff case) as transmitter at every bit of a frame
  task automatic transmit_errors(input frame_t frame, input bit passive);
    bus_bit_t bits[$];
    bus_bit_t bus [$];
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    for (int at = 0; at < bus.size(); at++) begin
      err_kind_e kind;
      string label;
      int sof_step;
      int first;
      kind = transmit_flip_kind(bus, at);
      if (kind == ERR_NONE || bus[at].field == FLD_ACK_SLOT) continue;
      label = $sformatf(
          "transmit %s flip at bit %0d (%s %0d%s)",
          passive ? "passive" : "active",
          at,
          bus[at].field.name(),
          bus[at].index,
          bus[at].stuff ? " stuff" : ""
      );
      start_attempt(frame, passive, label, first);
      for (int i = 0; i <= at; i++)
      run_bit(bus[i].field == FLD_ACK_SLOT ? DOMINANT : RECESSIVE, i == at);
      // No retry: the bench withdraws the request to keep the scenario short
      withdraw_request();
      recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS);
      begin
        step_log_t entry;
        entry = steps[first+at];
        check_capture(label, entry, kind, 1'b1, bus[at].field, bus[at].index);
        check(entry.tx_error && entry.frame_clear, $sformatf(
              "%s: o_tx_error %b o_frame_clear %b", label, entry.tx_error, entry.frame_clear));
        // Transmit error event, except the arbitration stuff case; passive flags see no dominant
        if (kind == ERR_STUFF)
          check(event_list(first) == "", $sformatf(
                "%s: events '%s', expected none", label, event_list(first)));
        else
          check(event_list(first) == $sformatf("%0d:FC_TX_ERROR ", at), $sformatf(
                "%s: events '%s'", label, event_list(first)));
      end
      finish_error_attempt(first + at, passive, label);
    end
  endtask

  // The arbitration stuff exemption ends at RTR. Base data frame, identifier 0x010, DLC 1: SOF and
  // ID-28 .. ID-25 are five dominant bits, so a recessive stuff bit comes in front of ID-24; ID-21
  // .. ID-18 and RTR are five dominant bits, so a recessive stuff bit comes in front of IDE. Each
  // is sampled dominant in turn (another node drives dominant there). In front of ID-24 it is a
  // stuff error during arbitration with no event; in front of IDE it lies after RTR, in the
  // control field, so the bit error wins with a transmit-error event. Either way the attempt
  // ends and the flag starts in the next bit.
  task automatic stuff_exemption_ends_at_rtr(input bit passive);
    // Bits sent from SOF to the stuff bit in front of IDE, in bus order, 0 = dominant
    localparam string SENT_BITS = "000001001000001";
    localparam int ID_STUFF_AT = 5;
    localparam int IDE_STUFF_AT = 14;
    frame_t frame;
    frame = random_frame();
    frame.id[ID_W-1:EXT_ID_W] = 11'h010;
    frame.ide = 1'b0;
    frame.rtr = 1'b0;
    frame.dlc = 4'd1;
    for (int which = 0; which < 2; which++) begin
      int at;
      err_kind_e kind;
      field_e err_field_expected;
      int err_index_expected;
      string role;
      string next_bit_name;
      string label;
      int first;
      string events_expected;
      step_log_t entry;
      at = which ? IDE_STUFF_AT : ID_STUFF_AT;
      kind = which ? ERR_BIT : ERR_STUFF;
      err_field_expected = which ? FLD_IDE : FLD_ID_A;
      err_index_expected = which ? 0 : 4;
      role = passive ? "passive" : "active";
      next_bit_name = which ? "IDE" : "ID-24";
      label = $sformatf(
          "%s transmitter, base 0x010: recessive stuff bit in front of %s sampled dominant",
          role,
          next_bit_name
      );
      start_attempt(frame, passive, label, first);
      for (int i = 0; i <= at; i++) run_bit(i == at ? DOMINANT : RECESSIVE, 1'b0);
      // No retry: the bench withdraws the request, as a single-shot host would see it end
      withdraw_request();
      recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS);
      for (int i = 0; i <= at; i++) begin
        logic expected_bit;
        expected_bit = (SENT_BITS[i] == "1") ? RECESSIVE : DOMINANT;
        check(steps[first+i].drive_enable === 1'b1 && steps[first+i].drive_bit === expected_bit,
              $sformatf(
              "%s: bit %0d sent %b enable %b, expected %b",
              label,
              i,
              steps[first+i].drive_bit,
              steps[first+i].drive_enable,
              expected_bit
              ));
        if (i < at)
          check(!steps[first+i].err_valid && !steps[first+i].tx_lost && !steps[first+i].tx_error,
                $sformatf("%s: error, loss or end of the attempt at bit %0d", label, i));
      end
      entry = steps[first+at];
      check(entry.field == err_field_expected && entry.index == err_index_expected, $sformatf(
            "%s: position %s %0d in the step, expected %s %0d",
            label,
            entry.field.name(),
            entry.index,
            err_field_expected.name(),
            err_index_expected
            ));
      check(entry.sampled === DOMINANT && entry.drive_bit === RECESSIVE, $sformatf(
            "%s: sent %b sampled %b", label, entry.drive_bit, entry.sampled));
      check_capture(label, entry, kind, 1'b1, err_field_expected, err_index_expected);
      check(entry.tx_error && entry.frame_clear && !entry.tx_lost && !entry.arb_valid, $sformatf(
            "%s: o_tx_error %b o_frame_clear %b o_tx_lost %b o_arb_lost_valid %b",
            label,
            entry.tx_error,
            entry.frame_clear,
            entry.tx_lost,
            entry.arb_valid
            ));
      if (which)
        check(entry.fc_valid && entry.fc_kind == FC_TX_ERROR, $sformatf(
              "%s: event %b %s in the clock after the step, expected FC_TX_ERROR",
              label,
              entry.fc_valid,
              entry.fc_kind.name()
              ));
      else
        check(!entry.fc_valid, $sformatf(
              "%s: event %s in the clock after the step, expected none", label, entry.fc_kind.name()
              ));
      events_expected = which ? $sformatf("%0d:FC_TX_ERROR ", at) : "";
      check(event_list(first) == events_expected, $sformatf(
            "%s: events '%s', expected '%s'", label, event_list(first), events_expected));
      check(entry.next_enable === !passive && (passive || entry.next_bit === DOMINANT), $sformatf(
            "%s: first flag bit %b enable %b loaded in the step",
            label,
            entry.next_bit,
            entry.next_enable
            ));
      finish_error_attempt(first + at, passive, label);
    end
  endtask

  // ACK errors: active (event at the ACK slot) and passive (event only on a dominant bit in its
  // passive flag)
  task automatic ack_errors();
    frame_t frame;
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    int ack_at;
    for (int passive = 0; passive < 2; passive++) begin
      for (int disturbed = 0; disturbed < 1 + passive; disturbed++) begin
        string label;
        int first;
        label = $sformatf(
            "ACK error %s%s",
            passive ? "passive" : "active",
            disturbed ? ", dominant bit in the flag" : ""
        );
        frame = random_frame();
        frame_bits(frame, RECESSIVE, bits);
        stuffed(bits, bus);
        foreach (bus[i]) if (bus[i].field == FLD_ACK_SLOT) ack_at = i;
        error_passive = 1'(passive);
        request_frame(frame);
        run_bit(RECESSIVE, 1'b0);
        first = steps.size();
        for (int i = 0; i <= ack_at; i++) run_bit(RECESSIVE, 1'b0);
        // Flag bits: with a dominant bit at flag bit 2 the passive flag restarts its count
        for (int i = 0; i < FLAG_BITS; i++)
        run_bit((disturbed && i == 2) ? DOMINANT : RECESSIVE, 1'b0);
        withdraw_request();
        recessive_bits(2 * FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + SUSPEND_BITS);
        check(
            steps[first+ack_at].err_valid && steps[first+ack_at].err_kind == ERR_ACK &&
              steps[first+ack_at].err_tx,
            $sformatf("%s: capture %s", label, steps[first+ack_at].err_kind.name()));
        if (!passive)
          check(event_list(first) == $sformatf("%0d:FC_TX_ERROR ", ack_at), $sformatf(
                "%s: events '%s'", label, event_list(first)));
        else if (disturbed)
          check(event_list(first) == $sformatf("%0d:FC_TX_ERROR ", ack_at + 3), $sformatf(
                "%s: events '%s'", label, event_list(first)));
        else
          check(event_list(first) == "", $sformatf(
                "%s: events '%s', expected none", label, event_list(first)));
        check(steps[$].idle, $sformatf("%s: idle again", label));
        error_passive = 1'b0;
        error_cases++;
      end
    end
  endtask

  // Receiver errors: stuff error at each stuff bit, form errors at each delimiter and EOF bit,
  // CRC error, bit error in the own ACK; the flag starts where the specification says
  task automatic receive_errors(input frame_t frame);
    bus_bit_t bits[$];
    bus_bit_t bus [$];
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    for (int at = 1; at < bus.size(); at++) begin
      err_kind_e kind;
      string label;
      int first;
      bit flip;
      int flag_after;
      flip = 1'b0;
      if (bus[at].stuff) kind = ERR_STUFF;
      else if (bus[at].field inside {FLD_CRC_DELIM, FLD_ACK_DELIM} ||
               (bus[at].field == FLD_EOF && bus[at].index < EOF_BITS - 1))
        kind = ERR_FORM;
      else if (bus[at].field == FLD_ACK_SLOT) begin
        kind = ERR_BIT;
        flip = 1'b1;
      end else continue;
      label = $sformatf("receive %s at bit %0d (%s %0d)", kind.name(), at, bus[at].field.name(),
                        bus[at].index);
      first = steps.size();
      for (int i = 0; i < at; i++) run_bit(bus[i].value, 1'b0);
      run_bit(flip ? DOMINANT : ~bus[at].value, flip);
      recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
      begin
        step_log_t entry;
        entry = steps[first+at];
        check_capture(label, entry, kind, 1'b0, bus[at].field, bus[at].index);
        check(entry.frame_clear && !entry.rx_deliver, $sformatf("%s: clear", label));
        // Receiver success at the ACK slot comes before a later error
        if (bus[at].field inside {FLD_ACK_DELIM, FLD_EOF})
          check(event_list(first) == $sformatf(
                "%0d:FC_RX_SUCCESS %0d:FC_RX_ERROR ",
                at - 1 - (bus[at].field == FLD_EOF ? bus[at].index + 1 : 0),
                at
                ), $sformatf("%s: events '%s'", label, event_list(first)));
        else
          check(event_list(first) == $sformatf("%0d:FC_RX_ERROR ", at), $sformatf(
                "%s: events '%s'", label, event_list(first)));
        for (int i = first; i < steps.size(); i++)
        check(!steps[i].rx_deliver, $sformatf("%s: delivered", label));
      end
      check_error_frame(first + at, 1'b0, label);
      error_cases++;
    end
  endtask

  // CRC error: a wrong CRC sequence; no ACK, reported at the ACK delimiter, flag from EOF bit 0
  task automatic crc_error(input frame_t frame, input bit delimiter_dominant);
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    int first;
    int ack_delim_at;
    int crc_delim_at;
    string label;
    label = delimiter_dominant ? "CRC error with a dominant CRC delimiter" : "CRC error";
    frame_bits(frame, RECESSIVE, bits);
    foreach (bits[i]) if (bits[i].field == FLD_CRC && bits[i].index == 7) bits[i].value ^= 1'b1;
    stuffed(bits, bus);
    foreach (bus[i]) begin
      if (bus[i].field == FLD_ACK_DELIM) ack_delim_at = i;
      if (bus[i].field == FLD_CRC_DELIM && !bus[i].stuff) crc_delim_at = i;
    end
    first = steps.size();
    for (int i = 0; i < bus.size(); i++)
      run_bit((delimiter_dominant && i == crc_delim_at) ? DOMINANT : bus[i].value, 1'b0);
    recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS);
    if (delimiter_dominant) begin
      step_log_t entry;
      entry = steps[first+crc_delim_at];
      check(entry.err_valid && entry.err_kind == ERR_FORM && entry.err_field == FLD_CRC_DELIM,
            $sformatf("%s: capture %s at %s", label, entry.err_kind.name(), entry.err_field.name()
            ));
      check_error_frame(first + crc_delim_at, 1'b0, label);
    end else begin
      step_log_t entry;
      entry = steps[first+ack_delim_at];
      check(!steps[first+crc_delim_at+1].drive_enable, $sformatf("%s: ACK sent", label));
      check(
          entry.err_valid && entry.err_kind == ERR_CRC && !entry.err_tx &&
            entry.err_field == FLD_ACK_DELIM,
          $sformatf(
          "%s: capture %b %s at %s",
          label,
          entry.err_valid,
          entry.err_kind.name(),
          entry.err_field.name()
          ));
      check(event_list(first) == $sformatf("%0d:FC_RX_ERROR ", ack_delim_at), $sformatf(
            "%s: events '%s'", label, event_list(first)));
      check_error_frame(first + ack_delim_at, 1'b0, label);
    end
    error_cases++;
  endtask

  // Overload: dominant at intermission bit 0 or 1, and a receiver's dominant last EOF bit
  task automatic overloads();
    for (int at = 0; at < 3; at++) begin
      frame_t frame;
      bus_bit_t bus[$];
      int first;
      int dominant_at;
      string label;
      label = (at < 2) ? $sformatf("overload at intermission bit %0d", at) :
          "overload at the last EOF bit";
      frame = random_frame();
      other_frame(frame, bus);
      first = steps.size();
      foreach (bus[i]) run_bit((at == 2 && i == bus.size() - 1) ? DOMINANT : bus[i].value, 1'b0);
      dominant_at = (at == 2) ? bus.size() - 1 : bus.size() + at;
      for (int i = 0; i < at && at < 2; i++) run_bit(RECESSIVE, 1'b0);
      if (at < 2) run_bit(DOMINANT, 1'b0);
      recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
      check(!steps[dominant_at].err_valid, $sformatf("%s: error reported", label));
      for (int i = 0; i < FLAG_BITS; i++)
      check(
          steps[first+dominant_at+1+i].field == FLD_OVL_FLAG &&
              steps[first+dominant_at+1+i].drive_enable &&
              steps[first+dominant_at+1+i].drive_bit == DOMINANT,
          $sformatf(
          "%s: overload flag bit %0d at %s enable %b",
          label,
          i,
          steps[first+dominant_at+1+i].field.name(),
          steps[first+dominant_at+1+i].drive_enable
          ));
      check(steps[first+dominant_at+1+FLAG_BITS].field == FLD_OVL_WAIT, $sformatf(
            "%s: overload wait", label));
      begin
        int delivered;
        delivered = 0;
        for (int i = first; i < steps.size(); i++) delivered += steps[i].rx_deliver;
        check(delivered == 1, $sformatf("%s: delivered %0d times", label, delivered));
      end
      check(event_list(first) == $sformatf("%0d:FC_RX_SUCCESS ", bus.size() - 1 - EOF_BITS - 1),
            $sformatf("%s: events '%s'", label, event_list(first)));
      check(steps[$].idle, $sformatf("%s: idle again", label));
    end
  endtask

  // Bus-off: entry, recessive only, an event for every eleven recessive bits, then integration
  task automatic bus_off_silence();
    int first;
    frame_t frame;
    tx_record = random_frame();
    tx_request = 1'b1;
    tx_pending = 1'b1;
    bus_off = 1'b1;
    first = steps.size();
    run_bit(RECESSIVE, 1'b0);
    check(steps[first].next_enable === 1'b0 && !steps[first].fc_valid, "bus-off entry");
    recessive_bits(5);
    run_bit(DOMINANT, 1'b0);
    recessive_bits(2 * IDLE_RUN_BITS + 3);
    for (int i = first; i < steps.size(); i++)
      check(
          !steps[i].drive_enable && !steps[i].tx_start && !steps[i].err_valid &&
            !steps[i].integrated,
          $sformatf("bus-off step %0d", i - first));
    // Entry step, five recessive (count 5), a dominant restarts, then 11 and 22 more
    check(event_list(first) == $sformatf(
          "%0d:FC_IDLE_11 %0d:FC_IDLE_11 ", 6 + IDLE_RUN_BITS, 6 + 2 * IDLE_RUN_BITS), $sformatf(
          "bus-off events '%s'", event_list(first)));
    bus_off = 1'b0;
    run_bit(RECESSIVE, 1'b0);
    check(steps[$].field == FLD_BUS_OFF, "bus-off released in a bus-off step");
    withdraw_request();
    integrate_and_idle();
  endtask

  // Listen-only: a frame received without ACK and without events; a request never starts
  task automatic listen_only_mode();
    frame_t frame;
    listen_only = 1'b1;
    frame = random_frame();
    receive_frame(frame, "listen-only receive");
    tx_record  = random_frame();
    tx_request = 1'b1;
    tx_pending = 1'b1;
    recessive_bits(5);
    for (int i = steps.size() - 5; i < steps.size(); i++)
      check(!steps[i].tx_start && !steps[i].next_enable, "listen-only starts a transmission");
    tx_request  = 1'b0;
    tx_pending  = 1'b0;
    listen_only = 1'b0;
  endtask

  // Loopback: the own frame accepted without an ACK and delivered
  task automatic loopback_mode();
    int sof_step;
    loopback = 1'b1;
    transmit_frame(random_frame(), 1'b1, "loopback without ACK", sof_step);
    recessive_bits(INTERMISSION_BITS + 1);
    loopback = 1'b0;
    self_rx  = 1'b1;
    transmit_frame(random_frame(), 1'b0, "self-reception", sof_step);
    recessive_bits(INTERMISSION_BITS + 1);
    self_rx = 1'b0;
  endtask

  // Receives another node's frame up to its first stuff bit and breaks that bit (a stuff error as
  // receiver); returns the step of the error
  task automatic receive_until_stuff_error(output int error_step);
    bus_bit_t bus[$];
    frame_t frame;
    int at;
    at = -1;
    while (at < 0) begin
      frame = random_frame();
      other_frame(frame, bus);
      foreach (bus[i]) if (bus[i].stuff && at < 0) at = i;
    end
    for (int i = 0; i < at; i++) run_bit(bus[i].value, 1'b0);
    run_bit(~bus[at].value, 1'b0);
    error_step = steps.size() - 1;
    check(steps[error_step].err_valid && steps[error_step].err_kind == ERR_STUFF,
          "stuff error as receiver");
  endtask

  // Superposed flags and dominant bits after the own flag: the other node's flag overlaps and
  // then holds the bus dominant; events for the first bit after the flag and every eighth bit
  task automatic superposition(input int wait_dominant, input bit passive);
    int error_step;
    int offsets[$];
    fc_kind_e kinds[$];
    string label;
    label = $sformatf("%s flag, %0d dominant bits after it", passive ? "passive" : "active",
                      wait_dominant);
    error_passive = passive;
    receive_until_stuff_error(error_step);
    // Other node: its flag from the second bit of ours, then dominant through the wait
    run_bit(RECESSIVE, 1'b0);
    for (int i = 1; i < FLAG_BITS + wait_dominant; i++) run_bit(DOMINANT, 1'b0);
    // A passive flag completes only after six equal bits: the superposed flag lengthens it
    recessive_bits(DELIM_BITS + INTERMISSION_BITS + 1 + (passive ? FLAG_BITS : 0));
    offsets.push_back(0);
    kinds.push_back(FC_RX_ERROR);
    if (wait_dominant > 0) begin
      offsets.push_back(1 + FLAG_BITS);
      kinds.push_back(FC_RX_ERROR_8);
    end
    for (int k = DOMINANT_SEQUENCE; k <= wait_dominant; k += DOMINANT_SEQUENCE) begin
      offsets.push_back(FLAG_BITS + k);
      kinds.push_back(FC_RX_ERROR_8);
    end
    check(event_list(error_step) == expected_events(offsets, kinds), $sformatf(
          "%s: events '%s', expected '%s'",
          label,
          event_list(
              error_step
          ),
          expected_events(
              offsets, kinds
          )
          ));
    for (int i = 1; i <= FLAG_BITS; i++)
      check(steps[error_step+i].drive_enable === !passive, $sformatf(
            "%s: flag bit %0d enable %b", label, i - 1, steps[error_step+i].drive_enable));
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_passive = 1'b0;
    error_cases++;
  endtask

  // A bit error in the own active flag starts a new flag in the next bit
  task automatic flag_bit_error(input int flag_bit);
    int error_step;
    string label;
    label = $sformatf("bit error at active flag bit %0d", flag_bit);
    receive_until_stuff_error(error_step);
    for (int i = 0; i < flag_bit; i++) run_bit(RECESSIVE, 1'b0);
    run_bit(RECESSIVE, 1'b1);
    recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
    begin
      step_log_t entry;
      entry = steps[error_step+1+flag_bit];
      check(
          entry.err_valid && entry.err_kind == ERR_BIT && entry.err_field == FLD_ERR_FLAG &&
            entry.err_index == flag_bit,
          $sformatf(
          "%s: capture %b %s at %s %0d",
          label,
          entry.err_valid,
          entry.err_kind.name(),
          entry.err_field.name(),
          entry.err_index
          ));
      check(event_list(error_step) == $sformatf("0:FC_RX_ERROR %0d:FC_RX_ERROR_8 ", 1 + flag_bit),
            $sformatf("%s: events '%s'", label, event_list(error_step)));
      check_error_frame(error_step + 1 + flag_bit, 1'b0, label);
    end
    error_cases++;
  endtask

  // Dominant in the error delimiter: a form error at index 0 .. 5, an overload at index 6
  task automatic delimiter_dominant(input int delimiter_index);
    int error_step;
    int at;
    string label;
    label = $sformatf("dominant at error delimiter index %0d", delimiter_index);
    receive_until_stuff_error(error_step);
    recessive_bits(FLAG_BITS + 1 + delimiter_index);
    run_bit(DOMINANT, 1'b0);
    at = steps.size() - 1;
    recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
    check(steps[at].field == FLD_ERR_DELIM && steps[at].index == delimiter_index, $sformatf(
          "%s: at %s %0d", label, steps[at].field.name(), steps[at].index));
    if (delimiter_index < DELIM_BITS - 2) begin
      check(steps[at].err_valid && steps[at].err_kind == ERR_FORM, $sformatf(
            "%s: capture %b %s", label, steps[at].err_valid, steps[at].err_kind.name()));
      check(event_list(error_step) == $sformatf("0:FC_RX_ERROR %0d:FC_RX_ERROR ", at - error_step),
            $sformatf("%s: events '%s'", label, event_list(error_step)));
      check_error_frame(at, 1'b0, label);
    end else begin
      check(!steps[at].err_valid && steps[at+1].field == FLD_OVL_FLAG && steps[at+1].drive_enable,
            $sformatf("%s: overload flag at %s", label, steps[at+1].field.name()));
      check(event_list(error_step) == "0:FC_RX_ERROR ", $sformatf(
            "%s: events '%s'", label, event_list(error_step)));
    end
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_cases++;
  endtask

  // An error-passive transmitter suspends for eight bits after its frame; a queued frame leaves
  // after them, and a dominant bit there is another node's SOF
  task automatic suspend_transmission(input bit other_starts);
    int first_sof;
    int second_sof;
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    frame_t frame;
    string label;
    label = other_starts ? "suspend, another node starts" : "suspend, queued frame";
    error_passive = 1'b1;
    frame = random_frame();
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    transmit_frame(frame, 1'b0, label, first_sof);
    if (!other_starts) begin
      transmit_frame(random_frame(), 1'b0, label, second_sof);
      check(second_sof - (first_sof + bus.size()) == INTERMISSION_BITS + SUSPEND_BITS, $sformatf(
            "%s: SOF after %0d recessive bits", label, second_sof - (first_sof + bus.size())));
      recessive_bits(INTERMISSION_BITS + SUSPEND_BITS + 1);
    end else begin
      recessive_bits(INTERMISSION_BITS + 2);
      check(steps[$].field == FLD_SUSPEND && steps[$].index == 1, $sformatf(
            "%s: suspend bit at %s %0d", label, steps[$].field.name(), steps[$].index));
      receive_frame(random_frame(), label);
    end
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_passive = 1'b0;
  endtask

  // Bus-off in the middle of an own frame ends the attempt, with nothing else in that step
  task automatic bus_off_in_frame();
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    frame_t frame;
    int first;
    frame = random_frame();
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    request_frame(frame);
    run_bit(RECESSIVE, 1'b0);
    for (int i = 0; i < 20; i++) run_bit(RECESSIVE, 1'b0);
    withdraw_request();
    bus_off = 1'b1;
    first   = steps.size();
    run_bit(RECESSIVE, 1'b0);
    check(
        steps[first].tx_error && !steps[first].err_valid && !steps[first].fc_valid &&
          !steps[first].next_enable && !steps[first].rx_deliver,
        $sformatf(
        "bus-off entry in a frame: tx_error %b err %b fc %b enable %b",
        steps[first].tx_error,
        steps[first].err_valid,
        steps[first].fc_valid,
        steps[first].next_enable
        ));
    recessive_bits(IDLE_RUN_BITS);
    check(event_list(first) == $sformatf("%0d:FC_IDLE_11 ", IDLE_RUN_BITS), $sformatf(
          "bus-off in a frame: events '%s'", event_list(first)));
    bus_off = 1'b0;
    run_bit(RECESSIVE, 1'b0);
    integrate_and_idle();
  endtask

  // Listen-only: an error runs a passive flag internally, with no drive and no event
  task automatic listen_only_error();
    int error_step;
    listen_only = 1'b1;
    receive_until_stuff_error(error_step);
    recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
    for (int i = error_step; i < steps.size(); i++)
      check(!steps[i].next_enable && !steps[i].fc_valid, $sformatf(
            "listen-only error: enable %b event %b at step %0d",
            steps[i].next_enable,
            steps[i].fc_valid,
            i - error_step
            ));
    check(steps[$].idle, "listen-only error: idle again");
    listen_only = 1'b0;
    error_cases++;
  endtask

  // A bit error in the own overload flag starts an error flag in the next bit
  task automatic overload_flag_bit_error(input int flag_bit);
    bus_bit_t bus[$];
    int first;
    int at;
    string label;
    label = $sformatf("bit error at overload flag bit %0d", flag_bit);
    other_frame(random_frame(), bus);
    first = steps.size();
    foreach (bus[i]) run_bit(bus[i].value, 1'b0);
    run_bit(DOMINANT, 1'b0);
    for (int i = 0; i < flag_bit; i++) run_bit(RECESSIVE, 1'b0);
    run_bit(RECESSIVE, 1'b1);
    at = steps.size() - 1;
    recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
    check(steps[at].field == FLD_OVL_FLAG && steps[at].err_valid && steps[at].err_kind == ERR_BIT,
          $sformatf(
          "%s: capture %b %s at %s",
          label,
          steps[at].err_valid,
          steps[at].err_kind.name(),
          steps[at].field.name()
          ));
    check(event_list(first) == $sformatf(
          "%0d:FC_RX_SUCCESS %0d:FC_RX_ERROR_8 ", bus.size() - EOF_BITS - 2, at - first), $sformatf(
          "%s: events '%s'", label, event_list(first)));
    check_error_frame(at, 1'b0, label);
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_cases++;
  endtask

  // A transmitter's error with dominant bits after its flag: an event for every eighth
  task automatic transmitter_wait_dominant(input int wait_dominant);
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    frame_t frame;
    int first;
    int at;
    int offsets[$];
    fc_kind_e kinds[$];
    string label;
    label = $sformatf("transmitter, %0d dominant bits after its flag", wait_dominant);
    frame = random_frame();
    frame_bits(frame, RECESSIVE, bits);
    stuffed(bits, bus);
    at = -1;
    foreach (bus[i]) if (bus[i].field == FLD_DLC && at < 0) at = i;
    request_frame(frame);
    run_bit(RECESSIVE, 1'b0);
    first = steps.size();
    for (int i = 0; i <= at; i++) run_bit(RECESSIVE, i == at);
    withdraw_request();
    for (int i = 0; i < FLAG_BITS; i++) run_bit(RECESSIVE, 1'b0);
    for (int i = 0; i < wait_dominant; i++) run_bit(DOMINANT, 1'b0);
    recessive_bits(DELIM_BITS + INTERMISSION_BITS + 1);
    offsets.push_back(at);
    kinds.push_back(FC_TX_ERROR);
    for (int k = DOMINANT_SEQUENCE; k <= wait_dominant; k += DOMINANT_SEQUENCE) begin
      offsets.push_back(at + FLAG_BITS + k);
      kinds.push_back(FC_TX_ERROR);
    end
    check(
        event_list(first) == expected_events(offsets, kinds), $sformatf(
        "%s: events '%s', expected '%s'", label, event_list(first), expected_events(offsets, kinds)
        ));
    check(steps[$].idle, $sformatf("%s: idle again", label));
    error_cases++;
  endtask

  // Receivers accept SRR, R1 and R0 at either level: a frame with them inverted is delivered
  task automatic reserved_bits_either_level(input bit extended);
    bus_bit_t bits[$];
    bus_bit_t unstuffed[$];
    bus_bit_t bus[$];
    bit message[$];
    logic [CRC_W-1:0] crc_bits;
    frame_t frame;
    int first;
    int delivered;
    frame = random_frame();
    frame.ide = extended;
    frame_bits(frame, RECESSIVE, bits);
    foreach (bits[i]) begin
      if (bits[i].field == FLD_R0 || bits[i].field == FLD_R1 ||
          (extended && bits[i].field == FLD_SRR_RTR))
        bits[i].value = ~bits[i].value;
      if (bits[i].field inside {[FLD_SOF : FLD_DATA]}) message.push_back(bits[i].value);
    end
    crc_bits = long_division(message);
    foreach (bits[i]) if (bits[i].field == FLD_CRC) bits[i].value = crc_bits[CRC_W-1-bits[i].index];
    stuffed(bits, bus);
    first = steps.size();
    foreach (bus[i]) run_bit(bus[i].value, 1'b0);
    recessive_bits(INTERMISSION_BITS + 1);
    delivered = 0;
    for (int i = first; i < steps.size(); i++) begin
      delivered += steps[i].rx_deliver;
      check(
          !steps[i].err_valid, $sformatf(
          "reserved bits inverted: error %s at %s", steps[i].err_kind.name(), steps[i].field.name()
          ));
    end
    check(delivered == 1, "reserved bits inverted: delivered");
    frames_received++;
  endtask

  // Reset in operation in the middle of an own frame: recessive at once, integration again
  task automatic reset_while_sending();
    request_frame(random_frame());
    for (int i = 0; i < 25; i++) run_bit(RECESSIVE, 1'b0);
    check(steps[$].transmitting, "sending before the reset");
    reset_unit();
    recessive_bits(1);
    check(!steps[$].drive_enable && !steps[$].next_enable && steps[$].field == FLD_INTEGRATE,
          "reset in operation while sending");
    recessive_bits(INTEGRATION_BITS);
    check(steps[$].idle, "idle after the reset");
  endtask

  // Random single flips in received frames: wherever an error is found, the capture and the one
  // receive-error event are in that step, the active flag starts in the next bit, nothing is
  // delivered after it and the node returns to idle
  int flips_detected;
  int flips_undetected;

  task automatic random_receive_flips(input int count);
    for (int frame = 0; frame < count; frame++) begin
      bus_bit_t bus[$];
      int first;
      int flip_at;
      int error_step;
      string label;
      other_frame(random_frame(), bus);
      flip_at = $urandom_range(bus.size() - 3, 1);
      label = $sformatf(
          "random flip %0d at bit %0d (%s %0d%s)",
          frame,
          flip_at,
          bus[flip_at].field.name(),
          bus[flip_at].index,
          bus[flip_at].stuff ? " stuff" : ""
      );
      first = steps.size();
      error_step = -1;
      foreach (bus[i]) begin
        run_bit(bus[i].value, i == flip_at);
        if (steps[$].err_valid) begin
          error_step = steps.size() - 1;
          break;
        end
      end
      recessive_bits(FLAG_BITS + DELIM_BITS + INTERMISSION_BITS + 1);
      if (error_step < 0) begin
        flips_undetected++;
        continue;
      end
      flips_detected++;
      check(steps[error_step].frame_clear && !steps[error_step].err_tx, $sformatf(
            "%s: clear %b tx %b", label, steps[error_step].frame_clear, steps[error_step].err_tx));
      check(steps[error_step].fc_valid && steps[error_step].fc_kind == FC_RX_ERROR, $sformatf(
            "%s: event %b %s in the error step",
            label,
            steps[error_step].fc_valid,
            steps[error_step].fc_kind.name()
            ));
      for (int i = first; i < error_step; i++)
      check(!steps[i].fc_valid || steps[i].fc_kind == FC_RX_SUCCESS, $sformatf(
            "%s: event %s before the error", label, steps[i].fc_kind.name()));
      for (int i = error_step + 1; i < steps.size(); i++)
      check(!steps[i].fc_valid && !steps[i].err_valid && !steps[i].rx_deliver, $sformatf(
            "%s: event %b error %b delivery %b after the error",
            label,
            steps[i].fc_valid,
            steps[i].err_valid,
            steps[i].rx_deliver
            ));
      // The flips end before the validity point: nothing is delivered before the error
      for (int i = first; i < error_step; i++)
      check(!steps[i].rx_deliver, $sformatf("%s: delivered before the error", label));
      check_error_frame(error_step, 1'b0, label);
      check(steps[$].idle, $sformatf("%s: idle again", label));
    end
  endtask

  // A dominant third intermission bit is SOF: a receiver takes the frame; a node with a request
  // pending joins as transmitter and sends the first identifier bit next
  task automatic sof_at_third_intermission_bit(input bit pending_request);
    bus_bit_t first_bus[$];
    bus_bit_t bits[$];
    bus_bit_t bus[$];
    frame_t frame;
    int sof_step;
    string label;
    label = pending_request ? "joined at a SOF in intermission" : "SOF in intermission";
    other_frame(random_frame(), first_bus);
    foreach (first_bus[i]) run_bit(first_bus[i].value, 1'b0);
    frame = random_frame();
    if (!pending_request) begin
      recessive_bits(INTERMISSION_BITS - 1);
      receive_frame(frame, label);
      return;
    end
    request_frame(frame);
    recessive_bits(INTERMISSION_BITS - 1);
    frame_bits(frame, DOMINANT, bits);
    stuffed(bits, bus);
    sof_step = steps.size();
    // The other node sends the same frame; a third node's ACK is the dominant ACK slot
    foreach (bus[i]) run_bit(bus[i].value, 1'b0);
    recessive_bits(INTERMISSION_BITS + 1);
    check(
        steps[sof_step].field == FLD_INTERMISSION && steps[sof_step].index == 2 &&
          steps[sof_step].frame_sof && steps[sof_step].tx_start,
        $sformatf(
        "%s: SOF step at %s %0d, start %b",
        label,
        steps[sof_step].field.name(),
        steps[sof_step].index,
        steps[sof_step].tx_start
        ));
    check(!steps[sof_step].drive_enable, $sformatf("%s: sent its own SOF", label));
    for (int i = 1; i < bus.size(); i++) begin
      logic sent;
      sent = (bus[i].field == FLD_ACK_SLOT && !bus[i].stuff) ? RECESSIVE : bus[i].value;
      check(steps[sof_step+i].drive_enable && steps[sof_step+i].drive_bit == sent, $sformatf(
            "%s: bit %0d (%s %0d) sent %b enable %b, expected %b",
            label,
            i,
            bus[i].field.name(),
            bus[i].index,
            steps[sof_step+i].drive_bit,
            steps[sof_step+i].drive_enable,
            sent
            ));
      check(!steps[sof_step+i].err_valid, $sformatf("%s: error at bit %0d", label, i));
    end
    check(steps[sof_step+bus.size()-1].tx_done, $sformatf("%s: not done", label));
    check(steps[$].idle, $sformatf("%s: idle again", label));
    frames_sent++;
  endtask

  initial begin
    int seed;
    int sof_step;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cases = 0;
    errors = 0;
    frames_received = 0;
    frames_sent = 0;
    arbitration_checked = 0;
    error_cases = 0;
    listen_only = 1'b0;
    loopback = 1'b0;
    self_rx = 1'b0;
    error_passive = 1'b0;
    bus_off = 1'b0;
    tx_record = random_frame();
    tx_request = 1'b0;
    tx_on_bus = 1'b0;
    tx_pending = 1'b0;
    sample_point = 1'b0;
    sampled_bit = 1'b1;
    // Random initial state: the units run a few clocks before the first reset
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    reset_unit();
    // Integration: a dominant bit restarts the count
    recessive_bits(6);
    run_bit(DOMINANT, 1'b0);
    check(!steps[$].integrated && steps[$].field == FLD_INTEGRATE, "dominant bit in integration");
    integrate_and_idle();
    every_format();
    back_to_back();
    for (int position = 0; position < ARB_POSITIONS; position++) arbitration_loss(position);
    transmit_errors(random_frame(), 1'b0);
    transmit_errors(random_frame(), 1'b1);
    stuff_exemption_ends_at_rtr(1'b0);
    stuff_exemption_ends_at_rtr(1'b1);
    ack_errors();
    receive_errors(random_frame());
    crc_error(random_frame(), 1'b0);
    crc_error(random_frame(), 1'b1);
    overloads();
    listen_only_mode();
    loopback_mode();
    bus_off_silence();
    bus_off_in_frame();
    superposition(0, 1'b0);
    superposition(3, 1'b0);
    superposition(2 * DOMINANT_SEQUENCE + 1, 1'b0);
    superposition(0, 1'b1);
    for (int i = 0; i < FLAG_BITS; i++) flag_bit_error(i);
    for (int i = 0; i < DELIM_BITS - 1; i++) delimiter_dominant(i);
    suspend_transmission(1'b0);
    suspend_transmission(1'b1);
    listen_only_error();
    for (int i = 0; i < FLAG_BITS; i++) overload_flag_bit_error(i);
    transmitter_wait_dominant(DOMINANT_SEQUENCE - 1);
    transmitter_wait_dominant(2 * DOMINANT_SEQUENCE);
    reserved_bits_either_level(1'b0);
    reserved_bits_either_level(1'b1);
    reset_while_sending();
    sof_at_third_intermission_bit(1'b0);
    sof_at_third_intermission_bit(1'b1);
    flips_detected   = 0;
    flips_undetected = 0;
    random_receive_flips(300);
    $display("FIGURE tb_bsp_proto random_flips_detected=%0d undetected=%0d", flips_detected,
             flips_undetected);
    // Reset in operation in the middle of a frame: integration again, then traffic
    begin
      bus_bit_t bus[$];
      other_frame(random_frame(), bus);
      for (int i = 0; i < bus.size() / 2; i++) run_bit(bus[i].value, 1'b0);
      reset_unit();
      integrate_and_idle();
    end
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      if ($urandom_range(1)) receive_frame(random_frame(), $sformatf("random receive %0d", frame));
      else begin
        transmit_frame(random_frame(), 1'b0, $sformatf("random send %0d", frame), sof_step);
        recessive_bits(INTERMISSION_BITS + 1);
      end
    end
    $display("FIGURE tb_bsp_proto frames_received=%0d frames_sent=%0d", frames_received,
             frames_sent);
    $display("FIGURE tb_bsp_proto arbitration_positions_checked=%0d of %0d", arbitration_checked,
             ARB_POSITIONS);
    $display("FIGURE tb_bsp_proto error_cases=%0d", error_cases);
    $display("RESULT tb_bsp_proto cases=%0d errors=%0d", cases, errors);
    $finish;
  end

endmodule
