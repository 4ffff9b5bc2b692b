// Classic CAN frame model for the olive_sync top-level bench: CRC-15, bit stuffing, frame building
// and parsing for base and extended frames, and the data-link engine (arbitration, ACK, error
// flags, interframe space) shared by the remote-node model and the bit-stream model.
`timescale 1ns / 1ps
package olive_sync_tb_can_pkg;

  // Line levels
  localparam bit DOM = 1'b0;
  localparam bit REC = 1'b1;

  // Field sizes of a classic CAN frame
  localparam int ID_BASE_BITS = 11;
  localparam int ID_EXT_BITS = 18;
  localparam int ID_FULL_BITS = 29;
  localparam int DLC_BITS = 4;
  localparam int DATA_BYTES_MAX = 8;
  localparam int BYTE_BITS = 8;
  localparam int CRC_BITS = 15;
  localparam logic [CRC_BITS-1:0] CRC_POLY = 15'h4599;
  localparam int STUFF_RUN = 5;
  localparam int EOF_BITS = 7;
  localparam int INTERMISSION_BITS = 3;
  localparam int ERROR_FLAG_BITS = 6;
  localparam int ERROR_DELIM_BITS = 8;
  localparam int IDLE_RECESSIVE_BITS = 11;
  localparam int HARD_SYNC_RECESSIVE_BITS = 10;
  // A superposed error flag lasts at most twice the flag length; longer is a stuck bus
  localparam int ERROR_FLAG_WAIT_MAX = 2 * ERROR_FLAG_BITS;

  // Positions of fields in the unstuffed bit sequence that starts with SOF
  localparam int IDX_SOF = 0;
  localparam int IDX_ID_FIRST = 1;
  localparam int IDX_RTR_SRR = 12;
  localparam int IDX_IDE = 13;
  localparam int IDX_BASE_DLC = 15;
  localparam int IDX_EXT_ID_B = 14;
  localparam int IDX_EXT_RTR = 32;
  localparam int IDX_EXT_DLC = 35;
  localparam int IDX_BASE_ARB_LAST = IDX_RTR_SRR;
  localparam int IDX_EXT_ARB_LAST = IDX_EXT_RTR;

  // Base identifiers whose seven most significant bits are all recessive are not allowed
  localparam int ID_BASE_LEGAL_MAX = 11'h7EF;

  // CRC-15 over the first count bits of a sequence, most significant bit first
  function automatic logic [CRC_BITS-1:0] crc15(input bit bits[$], input int count);
    logic [CRC_BITS-1:0] crc;
    bit crc_next;
    crc = '0;
    for (int i = 0; i < count; i++) begin
      crc_next = bits[i] ^ crc[CRC_BITS-1];
      crc = {crc[CRC_BITS-2:0], 1'b0};
      if (crc_next) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  // One classic CAN data or remote frame
  class can_frame;
    bit extended;
    bit remote;
    bit [ID_FULL_BITS-1:0] id;
    bit [DLC_BITS-1:0] dlc;
    bit [BYTE_BITS-1:0] data[DATA_BYTES_MAX];

    function new();
      extended = 1'b0;
      remote = 1'b0;
      id = '0;
      dlc = '0;
      foreach (data[i]) data[i] = '0;
    endfunction

    // Bytes in the data field: none in a remote frame; DLC 9..15 means 8
    function int data_len();
      if (remote) return 0;
      return (dlc > DATA_BYTES_MAX) ? DATA_BYTES_MAX : int'(dlc);
    endfunction

    function void set_data(input bit [8*DATA_BYTES_MAX-1:0] bytes_msb_first, input int length);
      dlc = DLC_BITS'(length);
      for (int i = 0; i < DATA_BYTES_MAX; i++) begin
        data[i] = bytes_msb_first[8*(DATA_BYTES_MAX-1-i)+:8];
      end
    endfunction

    function can_frame copy();
      can_frame other;
      other = new();
      other.extended = extended;
      other.remote = remote;
      other.id = id;
      other.dlc = dlc;
      other.data = data;
      return other;
    endfunction

    function bit equals(can_frame other);
      if (other == null) return 1'b0;
      if ((other.extended != extended) || (other.remote != remote) || (other.dlc != dlc)) begin
        return 1'b0;
      end
      if (extended && (other.id != id)) return 1'b0;
      if (!extended && (other.id[ID_BASE_BITS-1:0] != id[ID_BASE_BITS-1:0])) return 1'b0;
      for (int i = 0; i < data_len(); i++) begin
        if (other.data[i] != data[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The line format of the frames file
    function string to_string();
      string text;
      string bytes_text;
      bytes_text = "";
      for (int i = 0; i < data_len(); i++) bytes_text = $sformatf("%s%02x", bytes_text, data[i]);
      if (bytes_text == "") bytes_text = "-";
      if (extended) text = $sformatf("ext id=0x%08x", id);
      else text = $sformatf("std id=0x%03x", id[ID_BASE_BITS-1:0]);
      return $sformatf("%s rtr=%0d dlc=%0d data=%s", text, remote, dlc, bytes_text);
    endfunction

    // Last unstuffed bit of the arbitration field (RTR)
    function int arbitration_last();
      return extended ? IDX_EXT_ARB_LAST : IDX_BASE_ARB_LAST;
    endfunction

    // Unstuffed bits from SOF to the last CRC bit
    function void unstuffed_bits(ref bit bits[$]);
      logic [CRC_BITS-1:0] crc;
      bits.delete();
      bits.push_back(DOM);
      for (int i = ID_BASE_BITS - 1; i >= 0; i--) begin
        bits.push_back(extended ? id[ID_EXT_BITS+i] : id[i]);
      end
      if (extended) begin
        bits.push_back(REC);  // SRR
        bits.push_back(REC);  // IDE
        for (int i = ID_EXT_BITS - 1; i >= 0; i--) bits.push_back(id[i]);
        bits.push_back(remote);
        bits.push_back(DOM);  // r1
        bits.push_back(DOM);  // r0
      end else begin
        bits.push_back(remote);
        bits.push_back(DOM);  // IDE
        bits.push_back(DOM);  // r0
      end
      for (int i = DLC_BITS - 1; i >= 0; i--) bits.push_back(dlc[i]);
      for (int b = 0; b < data_len(); b++) begin
        for (int i = BYTE_BITS - 1; i >= 0; i--) bits.push_back(data[b][i]);
      end
      crc = crc15(bits, bits.size());
      for (int i = CRC_BITS - 1; i >= 0; i--) bits.push_back(crc[i]);
    endfunction
  endclass

  // Stuffing of the SOF-to-CRC sequence: after five equal bits one bit of the opposite level.
  // For every stuffed bit, is_stuff tells a stuff bit and unstuffed_index the source position.
  function automatic void stuff_bits(input bit bits[$], ref bit stuffed[$], ref bit is_stuff[$],
                                     ref int unstuffed_index[$]);
    bit run_value;
    int run_length;
    stuffed.delete();
    is_stuff.delete();
    unstuffed_index.delete();
    run_value  = REC;
    run_length = 0;
    foreach (bits[i]) begin
      stuffed.push_back(bits[i]);
      is_stuff.push_back(1'b0);
      unstuffed_index.push_back(i);
      if (bits[i] == run_value) begin
        run_length++;
      end else begin
        run_value  = bits[i];
        run_length = 1;
      end
      if (run_length == STUFF_RUN) begin
        stuffed.push_back(!run_value);
        is_stuff.push_back(1'b1);
        unstuffed_index.push_back(i);
        run_value  = !run_value;
        run_length = 1;
      end
    end
  endfunction

  // Longest distance in bits between two recessive-to-dominant edges of a stuffed sequence
  function automatic int longest_edge_gap(input bit stuffed[$]);
    int last_edge;
    int longest;
    last_edge = 0;
    longest   = 0;
    for (int i = 1; i < stuffed.size(); i++) begin
      if ((stuffed[i-1] == REC) && (stuffed[i] == DOM)) begin
        if (i - last_edge > longest) longest = i - last_edge;
        last_edge = i;
      end
    end
    return longest;
  endfunction

  typedef enum {
    DEC_BUSY,
    DEC_DONE,
    DEC_STUFF_ERROR
  } decode_status_e;

  // Receive-side parser of the stuffed SOF-to-CRC sequence, one bus bit at a time
  class can_rx_decoder;
    bit unstuffed[$];
    bit run_value;
    int run_length;
    bit expect_stuff;
    int total_length;
    bit crc_ok;
    can_frame frame;

    function new();
      reset();
    endfunction

    function void reset();
      unstuffed.delete();
      run_value = REC;
      run_length = 0;
      expect_stuff = 1'b0;
      total_length = -1;
      crc_ok = 1'b0;
      frame = null;
    endfunction

    function int field_value(input int first, input int width);
      int value;
      value = 0;
      for (int i = 0; i < width; i++) value = (value << 1) | int'(unstuffed[first+i]);
      return value;
    endfunction

    // Frame length once the DLC is known, from the header fields received so far
    function void update_length();
      int dlc_index;
      int bytes;
      bit is_ext;
      bit is_remote;
      int dlc_value;
      if ((total_length >= 0) || (unstuffed.size() <= IDX_IDE)) return;
      is_ext = unstuffed[IDX_IDE];
      dlc_index = is_ext ? IDX_EXT_DLC : IDX_BASE_DLC;
      if (unstuffed.size() < dlc_index + DLC_BITS) return;
      is_remote = is_ext ? unstuffed[IDX_EXT_RTR] : unstuffed[IDX_RTR_SRR];
      dlc_value = field_value(dlc_index, DLC_BITS);
      bytes = is_remote ? 0 : ((dlc_value > DATA_BYTES_MAX) ? DATA_BYTES_MAX : dlc_value);
      total_length = dlc_index + DLC_BITS + BYTE_BITS * bytes + CRC_BITS;
    endfunction

    function void finish();
      int data_index;
      logic [CRC_BITS-1:0] crc_calc;
      frame = new();
      frame.extended = unstuffed[IDX_IDE];
      if (frame.extended) begin
        frame.id = ID_FULL_BITS'((field_value(IDX_ID_FIRST, ID_BASE_BITS) << ID_EXT_BITS) |
                                 field_value(IDX_EXT_ID_B, ID_EXT_BITS));
        frame.remote = unstuffed[IDX_EXT_RTR];
        frame.dlc = DLC_BITS'(field_value(IDX_EXT_DLC, DLC_BITS));
        data_index = IDX_EXT_DLC + DLC_BITS;
      end else begin
        frame.id = ID_FULL_BITS'(field_value(IDX_ID_FIRST, ID_BASE_BITS));
        frame.remote = unstuffed[IDX_RTR_SRR];
        frame.dlc = DLC_BITS'(field_value(IDX_BASE_DLC, DLC_BITS));
        data_index = IDX_BASE_DLC + DLC_BITS;
      end
      for (int b = 0; b < frame.data_len(); b++) begin
        frame.data[b] = BYTE_BITS'(field_value(data_index + BYTE_BITS * b, BYTE_BITS));
      end
      crc_calc = crc15(unstuffed, total_length - CRC_BITS);
      crc_ok   = (crc_calc == CRC_BITS'(field_value(total_length - CRC_BITS, CRC_BITS)));
    endfunction

    function decode_status_e push(input bit value);
      if (expect_stuff) begin
        if (value == run_value) return DEC_STUFF_ERROR;
        expect_stuff = 1'b0;
        run_value = value;
        run_length = 1;
      end else begin
        unstuffed.push_back(value);
        if (value == run_value) begin
          run_length++;
        end else begin
          run_value  = value;
          run_length = 1;
        end
        expect_stuff = (run_length == STUFF_RUN);
        update_length();
      end
      if ((total_length >= 0) && (unstuffed.size() == total_length) && !expect_stuff) begin
        finish();
        return DEC_DONE;
      end
      return DEC_BUSY;
    endfunction
  endclass

  // Frames in the order they completed on the bus, for the frames file beside a bus trace
  class can_trace_log;
    realtime start_time[$];
    string sender[$];
    can_frame frame[$];
    // Comment lines for what ended without a complete frame (error or overload), in bus order
    realtime note_time[$];
    string note_text[$];

    function void add(input can_frame sent, input string node, input realtime sof_time);
      frame.push_back(sent.copy());
      sender.push_back(node);
      start_time.push_back(sof_time);
    endfunction

    function int size();
      return frame.size();
    endfunction

    // Kept in time order: a note is filed under the SOF of its frame or the time of its flag
    function void add_note(input string text, input realtime when);
      int index;
      index = note_time.size();
      while ((index > 0) && (note_time[index-1] > when)) index--;
      note_text.insert(index, text);
      note_time.insert(index, when);
    endfunction

    function bit write(input string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) return 1'b0;
      $fdisplay(fd, "# one line per frame completed on the bus, in bus order");
      $fwrite(fd, "# frame <std|ext> id=<hex> rtr=<0|1> dlc=<n> data=<hex bytes|-> ");
      $fdisplay(fd, "sender=<node> sof_ns=<t>");
      begin
        int next_note;
        next_note = 0;
        foreach (frame[i]) begin
          while ((next_note < note_text.size()) && (note_time[next_note] < start_time[i])) begin
            $fdisplay(fd, "# %s", note_text[next_note]);
            next_note++;
          end
          $fdisplay(fd, "frame %s sender=%s sof_ns=%0d", frame[i].to_string(), sender[i],
                    longint'(start_time[i]));
        end
        while (next_note < note_text.size()) begin
          $fdisplay(fd, "# %s", note_text[next_note]);
          next_note++;
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction
  endclass

  typedef enum {
    ST_INTEGRATE,
    ST_IDLE,
    ST_FRAME,
    ST_CRC_DELIM,
    ST_ACK_SLOT,
    ST_ACK_DELIM,
    ST_EOF,
    ST_INTERMISSION,
    ST_ERROR_FLAG,
    ST_ERROR_DELIM_WAIT,
    ST_ERROR_DELIM
  } link_state_e;

  // Data-link engine of one node. It is told each sampled bus bit (on_sample) and then offers
  // the level of the next bit (next_bit, next_enable). A pending frame starts at the first bit of
  // bus idle, or from its first identifier bit when a start of frame is sampled in the third
  // intermission bit. Error confinement is not modeled: the node stays error active.
  class can_node_engine;
    string name;
    bit report_errors;
    can_trace_log log;

    link_state_e state;
    int state_bits;
    int recessive_run;
    can_frame tx_queue[$];
    can_frame tx_frame;
    bit tx_bits[$];
    bit tx_is_stuff[$];
    int tx_unstuffed_index[$];
    int tx_pos;
    int sent_index;
    bit crc_ok;
    can_frame rx_frame;
    can_rx_decoder decoder;
    realtime sof_time;

    bit next_bit;
    bit next_enable;

    // Results
    can_frame received[$];
    can_frame sent[$];
    int bits_sampled;
    int arbitration_lost;
    int lost_at_index;
    can_frame lost_frame;
    int joined_starts;
    int acks_sent;
    int error_count;
    string last_error;

    // Every error this node detected, with the time of the sample that showed it
    string error_log[$];
    realtime error_log_time[$];

    // Sampled bits since the state was entered (the entering sample counts 0)
    int bits_in_state;

    // Flag raised on request: an active error flag or an overload flag in place of the bit
    // after sample bits_in_state == request_bit of state request_state
    bit request_armed;
    bit request_overload;
    link_state_e request_state;
    int request_bit;
    int error_flags_raised;
    int overload_flags_raised;
    realtime flag_raised_time[$];
    // Dominant bits from the start of this node's flag to the first recessive bit after it: for
    // the node that raised the first flag, the length of the superposed flags
    int flag_lengths[$];


    // Error episodes seen by this node: from the SOF of the frame an error interrupted (or the
    // sample before the flag outside a frame) to the last bit of the error or overload delimiter
    bit episode_open;
    realtime episode_start[$];
    realtime episode_end[$];

    function new(input string node_name);
      name = node_name;
      report_errors = 1'b1;
      log = null;
      decoder = new();
      tx_frame = null;
      bits_sampled = 0;
      arbitration_lost = 0;
      lost_at_index = -1;
      lost_frame = null;
      joined_starts = 0;
      acks_sent = 0;
      error_count = 0;
      last_error = "";
      bits_in_state = 0;
      request_armed = 1'b0;
      request_overload = 1'b0;
      request_state = ST_IDLE;
      request_bit = 0;
      error_flags_raised = 0;
      overload_flags_raised = 0;
      episode_open = 1'b0;
      reset();
    endfunction

    // After reset the node integrates: eleven recessive bits before it takes part
    function void reset();
      close_episode();
      if (tx_frame != null) tx_queue.push_front(tx_frame);
      tx_frame = null;
      state = ST_INTEGRATE;
      state_bits = 0;
      recessive_run = 0;
      decoder.reset();
      crc_ok = 1'b0;
      next_bit = REC;
      next_enable = 1'b0;
    endfunction

    function void queue_frame(input can_frame frame_to_send);
      tx_queue.push_back(frame_to_send.copy());
    endfunction

    function bit transmitting();
      return tx_frame != null;
    endfunction

    // Nothing pending, nothing in progress, bus idle
    function bit quiet();
      return (state == ST_IDLE) && (tx_queue.size() == 0) && (tx_frame == null);
    endfunction

    // A recessive-to-dominant edge now is a start of frame
    function bit hard_sync_allowed();
      return (state == ST_IDLE)
          || ((state == ST_INTERMISSION) && (state_bits == INTERMISSION_BITS - 1))
          || ((state == ST_INTEGRATE) && (recessive_run >= HARD_SYNC_RECESSIVE_BITS));
    endfunction

    function bit in_frame_state();
      return (state == ST_FRAME) || (state == ST_CRC_DELIM) || (state == ST_ACK_SLOT)
          || (state == ST_ACK_DELIM) || (state == ST_EOF);
    endfunction

    function void open_episode();
      if (episode_open) return;
      episode_open = 1'b1;
      episode_start.push_back(in_frame_state() ? sof_time : $realtime);
    endfunction

    function void close_episode();
      if (!episode_open) return;
      episode_open = 1'b0;
      episode_end.push_back($realtime);
    endfunction

    // The frame this node was sending ends without completing: a comment in the frames file
    function void note_terminated(input string why);
      if ((log != null) && (tx_frame != null)) begin
        log.add_note($sformatf(
                     "error-terminated frame %s sender=%s sof_ns=%0d (%s)",
                     tx_frame.to_string(),
                     name,
                     longint'(sof_time),
                     why
                     ), sof_time);
      end
    endfunction

    // Requests one flag; it replaces the bit after the chosen sample of the chosen state
    function void request_flag(input link_state_e where, input int bit_index, input bit overload);
      request_armed = 1'b1;
      request_state = where;
      request_bit = bit_index;
      request_overload = overload;
    endfunction

    function void raise_requested_flag();
      string kind;
      kind = request_overload ? "overload flag" : "error flag";
      request_armed = 1'b0;
      if (request_overload) overload_flags_raised++;
      else error_flags_raised++;
      flag_raised_time.push_back($realtime);
      open_episode();
      note_terminated($sformatf("%s raised by %s", kind, name));
      if ((log != null) && (tx_frame == null)) begin
        log.add_note($sformatf(
                     "%s raised by %s after %0d bits of %s at %0d ns",
                     kind,
                     name,
                     bits_in_state,
                     state.name(),
                     longint'($realtime)
                     ), $realtime);
      end
      if (tx_frame != null) tx_queue.push_front(tx_frame);
      tx_frame = null;
      state = ST_ERROR_FLAG;
      state_bits = 0;
      bits_in_state = 0;
    endfunction

    function void signal_error(input string what);
      error_log.push_back(what);
      error_log_time.push_back($realtime);
      open_episode();
      note_terminated(what);
      error_count++;
      last_error = what;
      if (report_errors) begin
        $display("ERROR %s: %s (state %s) at %0.0f ns", name, what, state.name(), $realtime);
      end
      if (tx_frame != null) tx_queue.push_front(tx_frame);
      tx_frame = null;
      state = ST_ERROR_FLAG;
      state_bits = 0;
    endfunction

    function void start_frame(input bit own_sof, input bit join_allowed);
      decoder.reset();
      void'(decoder.push(DOM));
      sof_time = $realtime;
      tx_frame = null;
      crc_ok   = 1'b0;
      if ((own_sof || join_allowed) && (tx_queue.size() > 0)) begin
        tx_frame = tx_queue.pop_front();
        begin
          bit bits[$];
          tx_frame.unstuffed_bits(bits);
          stuff_bits(bits, tx_bits, tx_is_stuff, tx_unstuffed_index);
        end
        tx_pos = 1;
        if (!own_sof) joined_starts++;
      end else if (own_sof) begin
        signal_error("start of frame driven with nothing to send");
        return;
      end
      state = ST_FRAME;
    endfunction

    function void frame_bit(input bit rx, input bit sent_bit);
      decode_status_e status;
      if (tx_frame != null) begin
        if (rx != sent_bit) begin
          if ((sent_bit == REC) && !tx_is_stuff[sent_index]
              && (tx_unstuffed_index[sent_index] >= IDX_ID_FIRST)
              && (tx_unstuffed_index[sent_index] <= tx_frame.arbitration_last())) begin
            arbitration_lost++;
            lost_at_index = tx_unstuffed_index[sent_index];
            lost_frame = tx_frame;
            tx_queue.push_front(tx_frame);
            tx_frame = null;
          end else begin
            signal_error(
                $sformatf(
                "bit error at stuffed bit %0d (sent %0d, read %0d)", sent_index, sent_bit, rx));
            return;
          end
        end
      end
      status = decoder.push(rx);
      if (status == DEC_STUFF_ERROR) begin
        signal_error("stuff error");
        return;
      end
      if (status == DEC_DONE) begin
        crc_ok   = decoder.crc_ok;
        rx_frame = decoder.frame;
        if (tx_frame != null) begin
          if (!crc_ok || !rx_frame.equals(tx_frame) || (tx_pos != tx_bits.size())) begin
            signal_error("frame read back differs from the frame sent");
            return;
          end
        end
        state = ST_CRC_DELIM;
      end
    endfunction

    function void frame_complete();
      if (tx_frame != null) begin
        sent.push_back(tx_frame);
        if (log != null) log.add(tx_frame, name, sof_time);
        tx_frame = null;
      end else begin
        received.push_back(rx_frame);
      end
      state = ST_INTERMISSION;
      state_bits = 0;
    endfunction

    // Level and enable of the next bit, from the state reached after the last sample
    function void plan_next();
      next_bit = REC;
      next_enable = 1'b0;
      case (state)
        ST_IDLE: begin
          if (tx_queue.size() > 0) begin
            next_bit = DOM;
            next_enable = 1'b1;
          end
        end
        ST_FRAME: begin
          if ((tx_frame != null) && (tx_pos < tx_bits.size())) begin
            sent_index = tx_pos;
            next_bit = tx_bits[tx_pos];
            next_enable = 1'b1;
            tx_pos++;
          end
        end
        ST_CRC_DELIM, ST_ACK_DELIM, ST_EOF: next_enable = (tx_frame != null);
        ST_ACK_SLOT: begin
          if (tx_frame != null) begin
            next_enable = 1'b1;
          end else if (crc_ok) begin
            next_bit = DOM;
            next_enable = 1'b1;
          end
        end
        ST_ERROR_FLAG: begin
          next_bit = DOM;
          next_enable = 1'b1;
        end
        default: ;
      endcase
    endfunction

    function void on_sample(input bit rx);
      bit sent_bit;
      bit drove;
      link_state_e state_before;
      state_before = state;
      sent_bit = next_bit;
      drove = next_enable;
      bits_sampled++;
      case (state)
        ST_INTEGRATE: begin
          if (rx == REC) begin
            recessive_run++;
            if (recessive_run >= IDLE_RECESSIVE_BITS) state = ST_IDLE;
          end else begin
            recessive_run = 0;
          end
        end
        ST_IDLE: begin
          if (rx == DOM) start_frame(drove && (sent_bit == DOM), 1'b0);
          else if (drove && (sent_bit == DOM))
            signal_error("start of frame sent, bus read recessive");
        end
        ST_INTERMISSION: begin
          if (rx == DOM) begin
            if (state_bits == INTERMISSION_BITS - 1) start_frame(1'b0, 1'b1);
            else signal_error("dominant bit in intermission (overload condition)");
          end else begin
            state_bits++;
            if (state_bits == INTERMISSION_BITS) state = ST_IDLE;
          end
        end
        ST_FRAME: frame_bit(rx, sent_bit);
        ST_CRC_DELIM: begin
          if (rx == DOM) signal_error("CRC delimiter dominant");
          else state = ST_ACK_SLOT;
        end
        ST_ACK_SLOT: begin
          if ((tx_frame != null) && (rx == REC)) begin
            signal_error("no acknowledge");
          end else begin
            if ((tx_frame == null) && drove && (sent_bit == DOM)) acks_sent++;
            state = ST_ACK_DELIM;
          end
        end
        ST_ACK_DELIM: begin
          if (rx == DOM) begin
            signal_error("ACK delimiter dominant");
          end else if ((tx_frame == null) && !crc_ok) begin
            begin
              string raw;
              raw = "";
              foreach (decoder.unstuffed[i]) raw = $sformatf("%s%0d", raw, decoder.unstuffed[i]);
              signal_error($sformatf("CRC error in %s: %s", rx_frame.to_string(), raw));
            end
          end else begin
            state = ST_EOF;
            state_bits = 0;
          end
        end
        ST_EOF: begin
          if (rx == DOM) begin
            signal_error("dominant bit in end of frame");
          end else begin
            state_bits++;
            if (state_bits == EOF_BITS) frame_complete();
          end
        end
        ST_ERROR_FLAG: begin
          state_bits++;
          if (state_bits == ERROR_FLAG_BITS) begin
            state = ST_ERROR_DELIM_WAIT;
            state_bits = 0;
          end
        end
        ST_ERROR_DELIM_WAIT: begin
          if (rx == REC) begin
            flag_lengths.push_back(ERROR_FLAG_BITS + state_bits);
            state = ST_ERROR_DELIM;
            state_bits = 1;
          end else begin
            state_bits++;
            if (state_bits > ERROR_FLAG_WAIT_MAX) begin
              signal_error("bus stuck dominant after error flag");
            end
          end
        end
        ST_ERROR_DELIM: begin
          if (rx == DOM) begin
            signal_error("dominant bit in error delimiter");
          end else begin
            state_bits++;
            if (state_bits == ERROR_DELIM_BITS) begin
              state = ST_INTERMISSION;
              state_bits = 0;
              close_episode();
            end
          end
        end
        default:  ;
      endcase
      if (state == state_before) bits_in_state++;
      else bits_in_state = 0;
      if (request_armed && (state == request_state) && (bits_in_state == request_bit)) begin
        raise_requested_flag();
      end
      plan_next();
    endfunction
  endclass

  // A frame with the given fields
  function automatic can_frame make_frame(input bit extended, input int id, input bit remote,
                                          input int dlc, input bit [8*DATA_BYTES_MAX-1:0] bytes);
    can_frame frame;
    frame = new();
    frame.extended = extended;
    frame.remote = remote;
    frame.id = extended ? ID_FULL_BITS'(id) : ID_FULL_BITS'(id & ((1 << ID_BASE_BITS) - 1));
    frame.set_data(bytes, dlc);
    return frame;
  endfunction

  // A random data frame, base or extended, with a legal identifier
  function automatic can_frame random_frame(input bit allow_extended);
    can_frame frame;
    bit [8*DATA_BYTES_MAX-1:0] bytes;
    int id;
    bit extended;
    extended = allow_extended && ($urandom_range(1, 0) == 1);
    id = extended ? int'($urandom_range(32'h1FFFFFFF, 0)) :
        int'($urandom_range(ID_BASE_LEGAL_MAX, 0));
    if (extended && ((id >> ID_EXT_BITS) > ID_BASE_LEGAL_MAX)) id = id & 32'h1FBFFFFF;
    bytes = {$urandom(), $urandom()};
    frame = make_frame(extended, id, 1'b0, int'($urandom_range(DATA_BYTES_MAX, 0)), bytes);
    return frame;
  endfunction

endpackage
