// System harness: olive_sync and olive_bsp wired as an integrator would, olive_sync configured over
// SPI, on the shared bus with its transceivers and two remote nodes; the host side of olive_bsp
// (transmit queue, receive with random delays), monitors of its strobes, and the bus traces with
// the trace for the independent decoder. Pins only.
`timescale 1ns / 1ps
module olive_sys_tb_system
  import olive_sync_tb_can_pkg::*;
#(
    parameter string NAME = "tb_sys",
    parameter longint WATCHDOG_CLOCKS = 4_000_000
);

  localparam int REMOTES = 2;
  localparam int RESET_CLOCKS = 4;
  // The SPI slave takes a frame only after it has seen CS_n high for three clocks after reset
  localparam int SPI_AFTER_RESET_CLOCKS = 8;
  localparam int SHADOW_BYTES = 7;
  localparam int ACTIVE_BYTES = 7;
  localparam int POLL_CLOCKS = 40;
  localparam int COMMIT_WAIT_CLOCKS = 40_000;
  localparam logic [7:0] FLAGS_CLEAR_ALL = 8'h7F;
  localparam int BASE_ID_MAX = 11'h7EF;
  localparam int EXT_ID_BITS = 18;
  localparam string BSP_NAME = "olive_bsp";

  logic clk;
  logic rst_n;
  logic can_rx;
  logic [REMOTES-1:0] remote_txd;
  logic [REMOTES-1:0] remote_rxd;

  // olive_bsp pins
  logic bsp_tx_bit;
  logic bsp_tx_enable;
  logic listen_only;
  logic loopback;
  logic tx_valid;
  logic tx_ready;
  olive_bsp_pkg::frame_t tx_record;
  logic tx_status_valid;
  olive_bsp_pkg::tx_status_e tx_status;
  logic rx_valid;
  logic rx_ready;
  olive_bsp_pkg::frame_t rx_record;
  logic rx_overrun;
  logic arb_lost_valid;
  logic [olive_bsp_pkg::ARB_POS_W-1:0] arb_lost_pos;
  logic err_valid;
  olive_bsp_pkg::err_kind_e err_kind;
  logic err_tx;
  olive_bsp_pkg::field_e err_field;
  logic [olive_bsp_pkg::INDEX_W-1:0] err_index;
  logic fc_valid;
  olive_bsp_pkg::fc_kind_e fc_kind;
  logic bsp_sof;
  logic bsp_eof;
  logic transmitting;
  logic receiving;
  logic bsp_idle;
  logic integrated;
  logic error_frame;

  olive_sync_tb_harness #(
      .NAME           (NAME),
      .WATCHDOG_CLOCKS(WATCHDOG_CLOCKS),
      .STREAM         (1'b0),
      .REMOTES        (REMOTES)
  ) u_harness (
      .o_clk       (clk),
      .i_rst_n     (rst_n),
      .i_can_rx    (can_rx),
      .i_tx_bit    (bsp_tx_bit),
      .i_tx_enable (bsp_tx_enable),
      .o_xcvr_rxd  (can_rx),
      .i_remote_txd(remote_txd),
      .o_remote_rxd(remote_rxd),
      .o_bus_line  ()
  );

  olive_sync_tb_remote_node #(
      .NAME("remote0")
  ) u_remote0 (
      .i_rxd(remote_rxd[0]),
      .o_txd(remote_txd[0])
  );

  olive_sync_tb_remote_node #(
      .NAME("remote1")
  ) u_remote1 (
      .i_rxd(remote_rxd[1]),
      .o_txd(remote_txd[1])
  );

  // The committed mode of olive_sync sets olive_bsp's modes: listen-only without ACK or flags,
  // either loopback with the own frame accepted without an ACK from others
  assign listen_only = (u_harness.mode == olive_sync_pkg::MODE_LISTEN_ONLY);
  assign loopback = (u_harness.mode == olive_sync_pkg::MODE_LOOPBACK_INTERNAL)
      || (u_harness.mode == olive_sync_pkg::MODE_LOOPBACK_EXTERNAL);

  olive_bsp_top u_bsp (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sample_point   (u_harness.sample_point),
      .i_sampled_bit    (u_harness.sampled_bit),
      .i_bit_error      (u_harness.bit_error),
      .i_tx_point       (u_harness.tx_point),
      .o_tx_bit         (bsp_tx_bit),
      .o_tx_enable      (bsp_tx_enable),
      .i_listen_only    (listen_only),
      .i_loopback       (loopback),
      .i_self_rx        (1'b0),
      .i_single_shot    (1'b0),
      .i_error_passive  (1'b0),
      .i_bus_off        (1'b0),
      .i_tx_valid       (tx_valid),
      .o_tx_ready       (tx_ready),
      .i_tx_frame       (tx_record),
      .i_tx_abort       (1'b0),
      .o_tx_status_valid(tx_status_valid),
      .o_tx_status      (tx_status),
      .o_rx_valid       (rx_valid),
      .i_rx_ready       (rx_ready),
      .o_rx_frame       (rx_record),
      .o_rx_overrun     (rx_overrun),
      .o_arb_lost_valid (arb_lost_valid),
      .o_arb_lost_pos   (arb_lost_pos),
      .o_err_valid      (err_valid),
      .o_err_kind       (err_kind),
      .o_err_tx         (err_tx),
      .o_err_field      (err_field),
      .o_err_index      (err_index),
      .o_fc_valid       (fc_valid),
      .o_fc_kind        (fc_kind),
      .o_sof            (bsp_sof),
      .o_eof            (bsp_eof),
      .o_transmitting   (transmitting),
      .o_receiving      (receiving),
      .o_idle           (bsp_idle),
      .o_integrated     (integrated),
      .o_error_frame    (error_frame)
  );

  // ---------------------------------------------------------------------------------------------
  // Results, read by the tests
  // ---------------------------------------------------------------------------------------------
  can_trace_log bus_log;
  int errors;
  int cases;
  can_frame bsp_queued[$];
  can_frame bsp_sent[$];
  can_frame bsp_received[$];
  int status_count[olive_bsp_pkg::tx_status_e];
  int fc_count[olive_bsp_pkg::fc_kind_e];
  int err_events;
  int overruns;
  int arb_losses;
  int sync_bit_errors;
  int sof_strobes;
  int eof_strobes;
  realtime last_sof_time;
  // Intermission bits between the last EOF bit of an own frame and the SOF of the next own frame
  bit gap_counting;
  int gap_bits;
  int own_gaps[$];
  // Host receive delay: the record is taken 0 .. rx_delay_max clocks after it is valid
  int rx_delay_max;

  initial begin
    rst_n = 1'b0;
    tx_valid = 1'b0;
    tx_record = '0;
    rx_ready = 1'b0;
    errors = 0;
    cases = 0;
    err_events = 0;
    overruns = 0;
    arb_losses = 0;
    sync_bit_errors = 0;
    sof_strobes = 0;
    eof_strobes = 0;
    last_sof_time = 0.0;
    gap_counting = 1'b0;
    gap_bits = 0;
    rx_delay_max = 2000;
    bus_log = new();
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR %s: %s at %0.0f ns", NAME, what, $realtime);
  endtask

  task automatic check_value(input string what, input longint got, input longint expected);
    cases++;
    if (got != expected) fail($sformatf("%s: got %0d, expected %0d", what, got, expected));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frame records: the bench's frame objects to and from olive_bsp's frame_t
  // ---------------------------------------------------------------------------------------------
  function automatic olive_bsp_pkg::frame_t to_record(input can_frame frame);
    olive_bsp_pkg::frame_t record;
    record = '0;
    record.ide = frame.extended;
    record.rtr = frame.remote;
    record.dlc = frame.dlc;
    if (frame.extended) record.id = frame.id;
    else record.id = {frame.id[ID_BASE_BITS-1:0], EXT_ID_BITS'(0)};
    for (int i = 0; i < frame.data_len(); i++) record.data[i] = frame.data[i];
    return record;
  endfunction

  function automatic can_frame from_record(input olive_bsp_pkg::frame_t record);
    can_frame frame;
    frame = new();
    frame.extended = record.ide;
    frame.remote = record.rtr;
    frame.dlc = record.dlc;
    frame.id = record.ide ? record.id : ID_FULL_BITS'(record.id[ID_FULL_BITS-1:EXT_ID_BITS]);
    for (int i = 0; i < DATA_BYTES_MAX; i++) frame.data[i] = record.data[i];
    return frame;
  endfunction

  // A random frame of any format: base or extended, data or remote, DLC 0 .. dlc_max. The two low bits
  // of the base identifier name the sender, so two nodes never send the same identifier.
  function automatic can_frame random_any_frame(input int node, input int dlc_max);
    bit extended;
    bit remote;
    int base_id;
    int id;
    bit [8*DATA_BYTES_MAX-1:0] bytes;
    extended = ($urandom_range(1, 0) == 1);
    remote = ($urandom_range(3, 0) == 0);
    base_id = (int'($urandom_range(BASE_ID_MAX, 0)) & ~3) | node;
    id = extended ? ((base_id << EXT_ID_BITS) | int'($urandom_range((1 << EXT_ID_BITS) - 1, 0))) :
        base_id;
    bytes = {$urandom(), $urandom()};
    return make_frame(extended, id, remote, int'($urandom_range(dlc_max, 0)), bytes);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bring-up: reset, the timing set and mode written over SPI, its commit at bus idle
  // ---------------------------------------------------------------------------------------------
  task automatic bring_up(input logic [7:0] mode);
    logic [63:0] data;
    int waited;
    logic [63:0] shadow;
    // The remote engines exist from their first time step on
    #1;
    u_remote0.engine.log = bus_log;
    u_remote1.engine.log = bus_log;
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SPI_AFTER_RESET_CLOCKS) @(posedge clk);
    shadow = {
      8'h00,
      8'h00,
      mode,
      8'(olive_sync_pkg::DEFAULT_SJW),
      8'(olive_sync_pkg::DEFAULT_PHASE_SEG2),
      8'(olive_sync_pkg::DEFAULT_PHASE_SEG1),
      8'(olive_sync_pkg::DEFAULT_PROP_SEG),
      8'(olive_sync_pkg::DEFAULT_PRESCALER)
    };
    u_harness.spi_write(olive_sync_pkg::ADDR_SHADOW_PRESCALER, SHADOW_BYTES, shadow);
    waited = 0;
    data   = '0;
    while (!data[olive_sync_pkg::FLAG_CONFIG_COMMITTED]) begin
      repeat (POLL_CLOCKS) @(posedge clk);
      waited += POLL_CLOCKS;
      u_harness.spi_read(olive_sync_pkg::ADDR_FLAGS, 1, data);
      if (waited > COMMIT_WAIT_CLOCKS) begin
        fail("olive_sync did not commit the configuration");
        return;
      end
    end
    u_harness.spi_read(olive_sync_pkg::ADDR_ACTIVE_PRESCALER, ACTIVE_BYTES, data);
    check_value("active set read back over SPI", longint'(data[8*ACTIVE_BYTES-1:0]),
                longint'(shadow[8*ACTIVE_BYTES-1:0]));
    u_harness.spi_write(olive_sync_pkg::ADDR_FLAGS, 1, 64'(FLAGS_CLEAR_ALL));
    check_value("o_mode after the commit", longint'(u_harness.mode), longint'(mode[1:0]));
    waited = 0;
    while (!integrated) begin
      repeat (POLL_CLOCKS) @(posedge clk);
      waited += POLL_CLOCKS;
      if (waited > COMMIT_WAIT_CLOCKS) begin
        fail("olive_bsp did not integrate on the bus");
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Host side. Inputs change on the falling clock edge, half a clock from olive_bsp's sampling.
  // ---------------------------------------------------------------------------------------------
  task automatic send_request(input can_frame frame);
    @(negedge clk);
    tx_valid  = 1'b1;
    tx_record = to_record(frame);
    while (!tx_ready) @(negedge clk);
    // Ready at this falling edge: the next rising edge takes the request
    bsp_queued.push_back(frame.copy());
    @(negedge clk);
    tx_valid  = 1'b0;
    tx_record = '0;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if ((rst_n === 1'b1) && (rx_valid === 1'b1)) begin
        repeat ($urandom_range(rx_delay_max, 0)) @(negedge clk);
        rx_ready = 1'b1;
        check_base_tail(rx_record);
        bsp_received.push_back(from_record(rx_record));
        @(negedge clk);
        rx_ready = 1'b0;
      end
    end
  end

  // A received record keeps id[17:0] clear in base format and the bytes not on the bus clear
  task automatic check_base_tail(input olive_bsp_pkg::frame_t record);
    int bytes;
    cases++;
    if (!record.ide && (record.id[EXT_ID_BITS-1:0] != 0)) begin
      fail($sformatf("received base record with id[17:0] = 0x%05x", record.id[EXT_ID_BITS-1:0]));
    end
    bytes = record.rtr ? 0 : ((record.dlc > DATA_BYTES_MAX) ? DATA_BYTES_MAX : int'(record.dlc));
    for (int i = bytes; i < DATA_BYTES_MAX; i++) begin
      if (record.data[i] != 0) fail($sformatf("received record byte %0d not on the bus is set", i));
    end
  endtask

  // Strobe monitors, on the falling edge (every output is a flop of the rising edge)
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (tx_status_valid) begin
        status_count[tx_status]++;
        if (tx_status == olive_bsp_pkg::TXS_SENT) begin
          if (bsp_sent.size() < bsp_queued.size()) begin
            bsp_sent.push_back(bsp_queued[bsp_sent.size()]);
            bus_log.add(bsp_queued[bsp_sent.size()-1], BSP_NAME, last_sof_time);
          end else begin
            fail("status SENT without a request");
          end
        end
      end
      if (fc_valid) fc_count[fc_kind]++;
      if (err_valid) begin
        err_events++;
        $display("ERROR %s: olive_bsp error %s as %s at %s index %0d, %0.0f ns", NAME,
                 err_kind.name(), err_tx ? "transmitter" : "receiver", err_field.name(), err_index,
                 $realtime);
      end
      if (rx_overrun) overruns++;
      if (arb_lost_valid) arb_losses++;
      if (u_harness.bit_error) sync_bit_errors++;
      if (bsp_eof) eof_strobes++;
      if (bsp_sof) begin
        sof_strobes++;
        last_sof_time = $realtime;
        // The SOF step itself is the last sample point counted
        if (gap_counting && transmitting) own_gaps.push_back(gap_bits - 1);
        gap_counting = 1'b0;
      end
      if (u_harness.sample_point && gap_counting) gap_bits++;
      if (bsp_eof && tx_status_valid && (tx_status == olive_bsp_pkg::TXS_SENT)) begin
        gap_counting = 1'b1;
        gap_bits = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Traces. The harness writes the bus level as it is to <name>_bus.vcd, with every frame in
  // <name>_bus.frames. sigrok-cli's CAN decoder takes DLC 9 .. 15 as flexible-data-rate lengths
  // and reads data bytes after a remote frame's DLC, so <name>.vcd, the trace handed to it, holds
  // the bus recessive over those frames and <name>.frames lists them as comments only. The bench
  // checks above still check every frame. Error episodes are held recessive as well: the
  // decoder has no error frames, and the bench fails on every error itself.
  // ---------------------------------------------------------------------------------------------
  localparam int BIT_CLOCKS = (1 + olive_sync_pkg::DEFAULT_PROP_SEG
      + olive_sync_pkg::DEFAULT_PHASE_SEG1 + olive_sync_pkg::DEFAULT_PHASE_SEG2)
      * olive_sync_pkg::DEFAULT_PRESCALER;
  localparam real CLOCK_NS = 25.0;
  localparam real BIT_NS = CLOCK_NS * BIT_CLOCKS;
  localparam int DECODER_DLC_MAX = 8;
  // The mask opens within the intermission before the SOF and closes within the EOF: it spans
  // the stuffed SOF-to-CRC bits, the CRC delimiter and the ACK slot and delimiter at the slowest
  // node's bit time, plus one bit
  localparam real MASK_BEFORE_BITS = 1.5;
  localparam int MASK_TAIL_BITS = 3;
  localparam real MASK_RATE_MARGIN = 0.02;
  localparam real MASK_AFTER_BITS = 1.0;
  localparam string LIMIT_REMOTE_DLC = "remote frame with DLC above 0";
  localparam string LIMIT_DATA_DLC = "data frame with DLC 9..15";

  realtime line_time[$];
  logic line_value[$];
  realtime mask_start[$];
  realtime mask_end[$];
  int masked_remote_dlc;
  int masked_data_dlc;
  int masked_episodes;
  // olive_bsp's error episodes, from the frame's SOF (or the error) to the next bus idle
  realtime bsp_episode_start[$];
  realtime bsp_episode_end[$];
  bit bsp_episode_open;

  initial bsp_episode_open = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (err_valid && !bsp_episode_open) begin
        bsp_episode_open = 1'b1;
        bsp_episode_start.push_back((receiving || transmitting) ? last_sof_time : $realtime);
      end else if (bsp_episode_open && u_harness.bus_idle) begin
        bsp_episode_open = 1'b0;
        bsp_episode_end.push_back($realtime);
      end
    end
  end

  always @(u_harness.bus_line) begin
    line_time.push_back($realtime);
    line_value.push_back(u_harness.bus_line);
  end

  // Why sigrok-cli's CAN decoder cannot decode a classic frame, or "" when it can
  function automatic string decoder_limit(input can_frame frame);
    if (frame.remote && (frame.dlc != 0)) return LIMIT_REMOTE_DLC;
    if (!frame.remote && (frame.dlc > DECODER_DLC_MAX)) return LIMIT_DATA_DLC;
    return "";
  endfunction

  function automatic realtime frame_span_ns(input can_frame frame);
    bit bits[$];
    bit stuffed[$];
    bit is_stuff[$];
    int unstuffed_index[$];
    frame.unstuffed_bits(bits);
    stuff_bits(bits, stuffed, is_stuff, unstuffed_index);
    return ((stuffed.size() + MASK_TAIL_BITS) * (1.0 + MASK_RATE_MARGIN) + MASK_AFTER_BITS)
        * BIT_NS;
  endfunction

  function automatic bit masked(input realtime at);
    foreach (mask_start[i]) if ((at >= mask_start[i]) && (at < mask_end[i])) return 1'b1;
    return 1'b0;
  endfunction

  // Error episodes, which the decoder does not decode either: from before the SOF of the frame
  // in which the error was found to the end of the error delimiter (or to bus idle)
  function automatic void add_episodes(input realtime first[$], input realtime last[$]);
    foreach (first[i]) begin
      mask_start.push_back(first[i] - MASK_BEFORE_BITS * BIT_NS);
      mask_end.push_back((i < last.size()) ? last[i] : $realtime);
      masked_episodes++;
    end
  endfunction

  task automatic collect_masks();
    mask_start.delete();
    mask_end.delete();
    masked_remote_dlc = 0;
    masked_data_dlc   = 0;
    masked_episodes   = 0;
    add_episodes(u_remote0.engine.episode_start, u_remote0.engine.episode_end);
    add_episodes(u_remote1.engine.episode_start, u_remote1.engine.episode_end);
    add_episodes(bsp_episode_start, bsp_episode_end);
    foreach (bus_log.frame[i]) begin
      string limit;
      limit = decoder_limit(bus_log.frame[i]);
      if (limit != "") begin
        mask_start.push_back(bus_log.start_time[i] - MASK_BEFORE_BITS * BIT_NS);
        mask_end.push_back(bus_log.start_time[i] + frame_span_ns(bus_log.frame[i]));
        if (limit == LIMIT_REMOTE_DLC) masked_remote_dlc++;
        else masked_data_dlc++;
      end
    end
    // A mask must not reach into a frame that the decoder is to decode
    foreach (bus_log.frame[i]) begin
      if (decoder_limit(bus_log.frame[i]) == "") begin
        realtime first;
        realtime last;
        first = bus_log.start_time[i] - MASK_BEFORE_BITS * BIT_NS;
        last  = bus_log.start_time[i] + frame_span_ns(bus_log.frame[i]);
        cases++;
        foreach (mask_start[j]) begin
          if ((mask_start[j] < last) && (mask_end[j] > first)) begin
            fail($sformatf(
                 "decoder mask %0.0f .. %0.0f ns overlaps frame %s at %0.0f ns",
                 mask_start[j],
                 mask_end[j],
                 bus_log.frame[i].to_string(),
                 bus_log.start_time[i]
                 ));
          end
        end
      end
    end
  endtask

  // One value per nanosecond, the last level in it; a mask boundary counts as a change. A level
  // other than 0 or 1 is written as it is, so that the decoder check fails on it.
  function automatic bit write_decoder_trace(input string path);
    int fd;
    realtime event_time[$];
    longint last_ns;
    logic last_level;
    logic level;
    int line_index;
    fd = $fopen(path, "w");
    if (fd == 0) return 1'b0;
    foreach (line_time[i]) event_time.push_back(line_time[i]);
    foreach (mask_start[i]) begin
      event_time.push_back(mask_start[i]);
      event_time.push_back(mask_end[i]);
    end
    event_time.sort();
    $fdisplay(fd, "$timescale 1ns $end");
    $fdisplay(fd, "$scope module bus $end");
    $fdisplay(fd, "$var wire 1 ! can_bus $end");
    $fdisplay(fd, "$upscope $end");
    $fdisplay(fd, "$enddefinitions $end");
    $fdisplay(fd, "#0");
    $fdisplay(fd, "$dumpvars");
    $fdisplay(fd, "1!");
    $fdisplay(fd, "$end");
    last_ns = 0;
    last_level = 1'b1;
    line_index = 0;
    level = 1'b1;
    foreach (event_time[i]) begin
      longint now_ns;
      logic   out_level;
      while ((line_index < line_time.size()) && (line_time[line_index] <= event_time[i])) begin
        level = line_value[line_index];
        line_index++;
      end
      out_level = masked(event_time[i]) ? 1'b1 : level;
      now_ns = longint'(event_time[i]);
      if (now_ns < last_ns) now_ns = last_ns;
      if (out_level !== last_level) begin
        if (now_ns > last_ns) $fdisplay(fd, "#%0d", now_ns);
        $fdisplay(fd, "%b!", out_level);
        last_ns = now_ns;
        last_level = out_level;
      end
    end
    $fdisplay(fd, "#%0d", longint'($realtime) + 1);
    $fclose(fd);
    return 1'b1;
  endfunction

  // The frames the decoder must find, in bus order; the masked ones as comments with the reason
  function automatic bit write_decoder_frames(input string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) return 1'b0;
    $fdisplay(fd, "# frames on the bus that the decoder can decode, in bus order; the others are");
    $fdisplay(fd, "# masked recessive in the trace and listed as comments");
    foreach (bus_log.frame[i]) begin
      string limit;
      limit = decoder_limit(bus_log.frame[i]);
      $fdisplay(fd, "%sframe %s sender=%s sof_ns=%0d",
                (limit == "") ? "" : {"# masked, ", limit, ": "}, bus_log.frame[i].to_string(),
                bus_log.sender[i], longint'(bus_log.start_time[i]));
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  task automatic open_traces(input string outdir);
    u_harness.open_trace({outdir, "/", NAME, "_bus.vcd"});
  endtask

  task automatic close_traces(input string outdir);
    u_harness.close_trace();
    if (!bus_log.write({outdir, "/", NAME, "_bus.frames"})) fail("cannot write the frames file");
    collect_masks();
    if (!write_decoder_trace({outdir, "/", NAME, ".vcd"})) fail("cannot write the decoder trace");
    if (!write_decoder_frames({outdir, "/", NAME, ".frames"})) begin
      fail("cannot write the decoder frames file");
    end
    $display(
        "FIGURE %s decoder_masked_frames=%0d of %0d remote_dlc_above_0=%0d data_dlc_9_15=%0d%s",
        NAME, masked_remote_dlc + masked_data_dlc, bus_log.size(), masked_remote_dlc,
        masked_data_dlc, " (sigrok-cli's CAN decoder cannot decode them; the bench checks them)");
    $display("FIGURE %s decoder_masked_error_episodes=%0d (%s)", NAME, masked_episodes,
             "the decoder has no error frames; the bench counts every error");
  endtask

  // Assertions
  a_bsp_outputs_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {
        bsp_tx_bit,
        bsp_tx_enable,
        tx_ready,
        tx_status_valid,
        rx_valid,
        rx_overrun,
        err_valid,
        fc_valid,
        bsp_sof,
        bsp_eof,
        bsp_idle,
        integrated
      }
  ))
  else $error("%s: an olive_bsp output is unknown", NAME);

  a_tx_handshake_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_record
  ))
  else $error("%s: host dropped a transmit request before it was taken", NAME);

  a_listen_only_silent :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) listen_only |-> !bsp_tx_enable)
  else $error("%s: olive_bsp drives a bit in listen-only", NAME);

endmodule
