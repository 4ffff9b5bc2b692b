// Behavioural bit-level CAN node of the olive_bsp top bench, written from ISO 11898-1 (classical
// frames: coding, arbitration, error detection and signalling, overload, interframe space, fault
// confinement) and the olive_bsp specification's protocol rules, independently of the RTL.
`timescale 1ns / 1ps
package olive_bsp_tb_node_pkg;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;

  // Mode and error-state inputs of a node, read in every bit
  typedef struct packed {
    bit listen_only;
    bit loopback;
    bit self_rx;
    bit error_passive;
    bit bus_off;
  } node_modes_t;

  // Everything a node decides in one bit: the next bit it drives and the host-side results
  typedef struct {
    bit tx_bit;
    bit tx_enable;
    bit frame_sof;
    bit eof;
    bit start;
    bit done;
    bit lost;
    bit error;
    bit deliver;
    frame_t delivered;
    bit arb_lost;
    logic [ARB_POS_W-1:0] arb_pos;
    bit err;
    err_kind_e err_kind;
    bit err_tx;
    field_e err_field;
    logic [INDEX_W-1:0] err_index;
    bit fc;
    fc_kind_e fc_kind;
    bit transmitting;
    bit receiving;
    bit idle;
    bit integrated;
    bit error_frame;
  } step_result_t;

  function automatic step_result_t empty_result();
    step_result_t result;
    result.tx_bit = RECESSIVE;
    result.tx_enable = 0;
    result.frame_sof = 0;
    result.eof = 0;
    result.start = 0;
    result.done = 0;
    result.lost = 0;
    result.error = 0;
    result.deliver = 0;
    result.delivered = '0;
    result.arb_lost = 0;
    result.arb_pos = '0;
    result.err = 0;
    result.err_kind = ERR_NONE;
    result.err_tx = 0;
    result.err_field = FLD_INTEGRATE;
    result.err_index = '0;
    result.fc = 0;
    result.fc_kind = FC_NONE;
    result.transmitting = 0;
    result.receiving = 0;
    result.idle = 0;
    result.integrated = 0;
    result.error_frame = 0;
    return result;
  endfunction

  // The protocol of one node, one call per bit. The transmitter sends a bit sequence built in
  // advance from its record; the receiving side follows the sampled bits with its own stuff
  // monitor, CRC register and field sequencer, so both must agree on a clean bus.
  class protocol_engine;
    field_e field;
    int index;
    bit tx_bit;
    bit tx_enable;
    bit tx_role;
    bit sending;
    bit_queue_t tx_stream;
    int tx_pointer;
    bit stuff_on;
    bit stuff_tail;
    int stuff_run;
    bit stuff_previous;
    bit current_is_stuff;
    logic [CRC_W-1:0] crc;
    frame_t assembly;
    bit flag_active;
    bit flag_last;
    int flag_run;
    int wait_dominant;
    bit first_after_flag;
    bit crc_error_pending;
    bit ack_due;
    bit ack_deferred;
    // Rules of the model itself that a step broke (two events in one bit, stream mismatch)
    int model_faults;
    step_result_t result;

    function new();
      reset();
      model_faults = 0;
    endfunction

    function void reset();
      field = FLD_INTEGRATE;
      index = 0;
      tx_bit = RECESSIVE;
      tx_enable = 0;
      tx_role = 0;
      sending = 0;
      tx_stream.delete();
      tx_pointer = 0;
      stuff_on = 0;
      stuff_tail = 0;
      stuff_run = 0;
      stuff_previous = RECESSIVE;
      current_is_stuff = 0;
      crc = CAN_CRC_INIT;
      assembly = '0;
      flag_active = 0;
      flag_last = RECESSIVE;
      flag_run = 0;
      wait_dominant = 0;
      first_after_flag = 0;
      crc_error_pending = 0;
      ack_due = 0;
      ack_deferred = 0;
    endfunction

    function automatic bit in_frame(input field_e position);
      return position >= FLD_SOF && position <= FLD_EOF;
    endfunction

    function automatic bit is_arbitration(input field_e position);
      return position inside {FLD_ID_A, FLD_SRR_RTR, FLD_IDE, FLD_ID_B, FLD_RTR};
    endfunction

    // A stuff bit names the frame bit after it. Only a stuff bit in front of an identifier, SRR or
    // RTR bit lies in the arbitration field before the RTR bit, where a recessive stuff bit
    // monitored dominant is a stuff error with no transmit-error event; a base frame's IDE follows
    // RTR in the control field, so the stuff bit in front of it is not such a bit.
    function automatic bit is_stuff_before_rtr(input field_e position);
      return position inside {FLD_ID_A, FLD_SRR_RTR, FLD_ID_B, FLD_RTR};
    endfunction

    function void issue(input fc_kind_e kind, input node_modes_t modes);
      if (modes.listen_only) return;
      if (result.fc) model_faults++;
      result.fc = 1;
      result.fc_kind = kind;
    endfunction

    function void capture(input err_kind_e kind);
      result.err = 1;
      result.err_kind = kind;
      result.err_tx = tx_role;
      result.err_field = field;
      result.err_index = INDEX_W'(index);
    endfunction

    function void start_error_flag(input node_modes_t modes);
      field = FLD_ERR_FLAG;
      index = 0;
      flag_active = !modes.error_passive && !modes.listen_only;
      flag_run = 0;
      stuff_on = 0;
      current_is_stuff = 0;
      crc_error_pending = 0;
      ack_due = 0;
    endfunction

    function void start_overload(input node_modes_t modes);
      field = FLD_OVL_FLAG;
      index = 0;
      flag_active = !modes.listen_only;
      flag_run = 0;
    endfunction

    // An error detected in this bit: capture, end of the attempt, the event, a flag next bit
    function void detect(input err_kind_e kind, input node_modes_t modes, input bit no_event);
      capture(kind);
      if (sending) begin
        result.error = 1;
        sending = 0;
      end
      ack_deferred = 0;
      if (tx_role) begin
        if (kind == ERR_ACK && modes.error_passive) ack_deferred = !modes.listen_only;
        else if (!no_event) issue(FC_TX_ERROR, modes);
      end else begin
        issue(FC_RX_ERROR, modes);
      end
      start_error_flag(modes);
    endfunction

    function void start_attempt(input frame_t active);
      tx_role = 1;
      sending = 1;
      tx_stream = stuffed_frame(active);
      result.start = 1;
    endfunction

    // A recessive bit where a pending request may start: SOF in the next bit
    function void try_start(input bit pending, input frame_t active, input node_modes_t modes);
      if (pending && !modes.bus_off && !modes.listen_only) begin
        start_attempt(active);
        field = FLD_SOF;
        index = 0;
        tx_pointer = 0;
      end
    endfunction

    function void begin_frame(input bit sampled);
      result.frame_sof = 1;
      assembly = '0;
      crc = CAN_CRC_INIT;
      shift_crc(sampled);
      stuff_on = 1;
      stuff_tail = 0;
      stuff_run = 1;
      stuff_previous = sampled;
      current_is_stuff = 0;
      crc_error_pending = 0;
      ack_due = 0;
      field = FLD_ID_A;
      index = 0;
    endfunction

    // A dominant bit sampled in idle, intermission bit 3 or suspend: another node's SOF
    function void sof_sampled(input bit join_allowed, input bit pending, input frame_t active,
                              input node_modes_t modes);
      begin_frame(DOMINANT);
      if (join_allowed && pending && !modes.bus_off && !modes.listen_only) begin
        start_attempt(active);
        tx_pointer = 1;
      end else begin
        tx_role = 0;
        sending = 0;
      end
    endfunction

    function void shift_crc(input bit sampled);
      bit feedback;
      feedback = sampled ^ crc[CRC_W-1];
      crc = {crc[CRC_W-2:0], 1'b0};
      if (feedback) crc = crc ^ CAN_CRC_POLY;
    endfunction

    function automatic int data_bits_of_assembly();
      return 8 * data_bytes(assembly);
    endfunction

    function void store(input bit sampled);
      case (field)
        FLD_ID_A: assembly.id[ID_W-1-index] = sampled;
        FLD_SRR_RTR: assembly.rtr = sampled;
        FLD_IDE: assembly.ide = sampled;
        FLD_ID_B: assembly.id[EXT_ID_W-1-index] = sampled;
        FLD_RTR: assembly.rtr = sampled;
        FLD_DLC: assembly.dlc[DLC_W-1-index] = sampled;
        FLD_DATA: assembly.data[index/8][7-(index%8)] = sampled;
        default: ;
      endcase
    endfunction

    // Position of the next frame bit, from the fields received so far
    function void advance();
      case (field)
        FLD_SOF: begin
          field = FLD_ID_A;
          index = 0;
        end
        FLD_ID_A:
        if (index < BASE_ID_W - 1) index++;
        else begin
          field = FLD_SRR_RTR;
          index = 0;
        end
        FLD_SRR_RTR: field = FLD_IDE;
        FLD_IDE: begin
          field = assembly.ide ? FLD_ID_B : FLD_R0;
          index = 0;
        end
        FLD_ID_B:
        if (index < EXT_ID_W - 1) index++;
        else begin
          field = FLD_RTR;
          index = 0;
        end
        FLD_RTR: field = FLD_R1;
        FLD_R1: field = FLD_R0;
        FLD_R0: begin
          field = FLD_DLC;
          index = 0;
        end
        FLD_DLC:
        if (index < DLC_W - 1) index++;
        else begin
          field = (data_bits_of_assembly() > 0) ? FLD_DATA : FLD_CRC;
          index = 0;
        end
        FLD_DATA:
        if (index < data_bits_of_assembly() - 1) index++;
        else begin
          field = FLD_CRC;
          index = 0;
        end
        FLD_CRC:
        if (index < CRC_W - 1) index++;
        else begin
          field = FLD_CRC_DELIM;
          index = 0;
        end
        FLD_CRC_DELIM: field = FLD_ACK_SLOT;
        FLD_ACK_SLOT: field = FLD_ACK_DELIM;
        FLD_ACK_DELIM: begin
          field = FLD_EOF;
          index = 0;
        end
        FLD_EOF:
        if (index < CAN_EOF_BITS - 1) index++;
        else begin
          field = FLD_INTERMISSION;
          index = 0;
        end
        default: ;
      endcase
    endfunction

    function automatic logic [ARB_POS_W-1:0] arbitration_position();
      case (field)
        FLD_ID_A: return ARB_POS_W'(index);
        FLD_SRR_RTR: return 5'd11;
        FLD_IDE: return 5'd12;
        FLD_ID_B: return ARB_POS_W'(13 + index);
        default: return 5'd31;
      endcase
    endfunction

    // One bit from SOF to the last EOF bit
    function void frame_step(input bit sampled, input node_modes_t modes);
      err_kind_e kind;
      bit sent;
      bit driven;
      sent   = tx_bit;
      driven = tx_enable;
      if (field == FLD_EOF && index == CAN_EOF_BITS - 1) result.eof = 1;
      if (current_is_stuff) begin
        if (sending && sent != !stuff_previous) model_faults++;
        if (sending && driven && sent != sampled) begin
          // A recessive stuff bit overwritten before the RTR bit is a stuff error without an
          // event; anywhere else the bit error wins over the stuff error of the same bit
          if (sent == RECESSIVE && is_stuff_before_rtr(field)) detect(ERR_STUFF, modes, 1);
          else detect(ERR_BIT, modes, 0);
          return;
        end
        if (sampled == stuff_previous) begin
          detect(ERR_STUFF, modes, 0);
          return;
        end
        stuff_run = 1;
        stuff_previous = sampled;
        current_is_stuff = 0;
        if (stuff_tail) stuff_on = 0;
        if (sending) tx_pointer++;
        return;
      end
      kind = ERR_NONE;
      if (sending) begin
        if (is_arbitration(field) && sent == RECESSIVE && sampled == DOMINANT) begin
          result.arb_lost = 1;
          result.arb_pos = arbitration_position();
          result.lost = 1;
          sending = 0;
          tx_role = 0;
        end else if (field == FLD_ACK_SLOT) begin
          if (sampled == RECESSIVE && !modes.loopback) kind = ERR_ACK;
        end else if (sent != sampled) begin
          kind = ERR_BIT;
        end
      end else if (field == FLD_ACK_SLOT && driven && sent == DOMINANT) begin
        if (sampled == RECESSIVE) kind = ERR_BIT;
      end else if ((field == FLD_CRC_DELIM || field == FLD_ACK_DELIM ||
                    (field == FLD_EOF && index < CAN_EOF_BITS - 1)) && sampled == DOMINANT) begin
        kind = ERR_FORM;
      end
      if (field == FLD_ACK_DELIM && crc_error_pending) kind = ERR_CRC;
      if (kind != ERR_NONE) begin
        detect(kind, modes, 0);
        return;
      end
      if (field == FLD_ACK_SLOT && !sending && driven && sent == DOMINANT)
        issue(FC_RX_SUCCESS, modes);
      if (field == FLD_CRC_DELIM) begin
        if (crc != '0) crc_error_pending = 1;
        else ack_due = !tx_role && !modes.listen_only;
      end
      if (field == FLD_SOF) begin
        begin_frame(sampled);
        if (sending) tx_pointer++;
        return;
      end
      store(sampled);
      if (field >= FLD_ID_A && field <= FLD_CRC) shift_crc(sampled);
      if (stuff_on) begin
        stuff_run = (sampled == stuff_previous) ? stuff_run + 1 : 1;
        stuff_previous = sampled;
        if (field == FLD_CRC && index == CRC_W - 1) begin
          stuff_tail = 1;
          if (stuff_run != CAN_STUFF_WIDTH) stuff_on = 0;
        end
        current_is_stuff = stuff_on && stuff_run == CAN_STUFF_WIDTH;
      end
      if (sending) tx_pointer++;
      if (field == FLD_EOF && index == CAN_EOF_BITS - 2 && !tx_role) begin
        result.deliver   = 1;
        result.delivered = assembly;
      end
      if (field == FLD_EOF && index == CAN_EOF_BITS - 1) begin
        if (sending) begin
          result.done = 1;
          sending = 0;
          issue(FC_TX_SUCCESS, modes);
          if (modes.loopback || modes.self_rx) begin
            result.deliver   = 1;
            result.delivered = assembly;
          end
        end else if (sampled == DOMINANT) begin
          start_overload(modes);
          return;
        end
      end
      advance();
    endfunction

    function void flag_step(input bit sampled, input node_modes_t modes);
      bit overload;
      overload = (field == FLD_OVL_FLAG);
      if (flag_active) begin
        if (sampled == RECESSIVE) begin
          capture(ERR_BIT);
          issue(tx_role ? FC_TX_ERROR : FC_RX_ERROR_8, modes);
          start_error_flag(modes);
          return;
        end
        index++;
        if (index == CAN_FLAG_BITS) enter_wait(overload);
        return;
      end
      if (ack_deferred && sampled == DOMINANT) begin
        issue(FC_TX_ERROR, modes);
        ack_deferred = 0;
      end
      if (flag_run == 0 || sampled != flag_last) flag_run = 1;
      else flag_run++;
      flag_last = sampled;
      index = flag_run;
      if (flag_run == CAN_FLAG_BITS) begin
        ack_deferred = 0;
        enter_wait(overload);
      end
    endfunction

    function void enter_wait(input bit overload);
      field = overload ? FLD_OVL_WAIT : FLD_ERR_WAIT;
      index = 0;
      wait_dominant = 0;
      first_after_flag = !overload;
    endfunction

    function void wait_step(input bit sampled, input node_modes_t modes);
      if (sampled == RECESSIVE) begin
        field = (field == FLD_OVL_WAIT) ? FLD_OVL_DELIM : FLD_ERR_DELIM;
        index = 0;
        first_after_flag = 0;
        return;
      end
      wait_dominant++;
      index = wait_dominant % CAN_DOMINANT_SEQUENCE;
      if (first_after_flag && !tx_role) issue(FC_RX_ERROR_8, modes);
      first_after_flag = 0;
      if (wait_dominant % CAN_DOMINANT_SEQUENCE == 0)
        issue(tx_role ? FC_TX_ERROR : FC_RX_ERROR_8, modes);
    endfunction

    function void delimiter_step(input bit sampled, input node_modes_t modes);
      if (sampled == DOMINANT) begin
        if (index < CAN_DELIM_BITS - 2) detect(ERR_FORM, modes, 0);
        else start_overload(modes);
        return;
      end
      if (index < CAN_DELIM_BITS - 2) index++;
      else begin
        field = FLD_INTERMISSION;
        index = 0;
      end
    endfunction

    function void choose_next_bit(input node_modes_t modes);
      tx_bit = RECESSIVE;
      tx_enable = 0;
      if (modes.bus_off || modes.listen_only || field == FLD_INTEGRATE || field == FLD_BUS_OFF)
        return;
      if (field == FLD_ERR_FLAG || field == FLD_OVL_FLAG) begin
        if (flag_active) begin
          tx_bit = DOMINANT;
          tx_enable = 1;
        end
      end else if (sending && in_frame(field)) begin
        tx_enable = 1;
        if (tx_pointer < tx_stream.size()) tx_bit = tx_stream[tx_pointer];
      end else if (!tx_role && field == FLD_ACK_SLOT && ack_due) begin
        tx_bit = DOMINANT;
        tx_enable = 1;
      end
    endfunction

    // One bit: the sampled value, the pending request and its record, the mode inputs
    function step_result_t step(input bit sampled, input bit pending, input frame_t active,
                                input node_modes_t modes);
      result = empty_result();
      if (modes.bus_off && field != FLD_BUS_OFF) begin
        if (sending) result.error = 1;
        sending = 0;
        tx_role = 0;
        field = FLD_BUS_OFF;
        index = 0;
        stuff_on = 0;
        current_is_stuff = 0;
        ack_deferred = 0;
      end else begin
        case (field)
          FLD_BUS_OFF:
          if (!modes.bus_off) begin
            field = FLD_INTEGRATE;
            index = 0;
          end else if (sampled == RECESSIVE) begin
            index++;
            if (index == CAN_IDLE_RUN_BITS) begin
              issue(FC_IDLE_11, modes);
              index = 0;
            end
          end else begin
            index = 0;
          end
          FLD_INTEGRATE:
          if (sampled == RECESSIVE) begin
            index++;
            if (index == CAN_INTEGRATION_BITS) begin
              field = FLD_IDLE;
              index = 0;
              try_start(pending, active, modes);
            end
          end else begin
            index = 0;
          end
          FLD_IDLE:
          if (sampled == DOMINANT) sof_sampled(1, pending, active, modes);
          else try_start(pending, active, modes);
          FLD_INTERMISSION:
          if (sampled == DOMINANT) begin
            if (index < CAN_INTERMISSION_BITS - 1) start_overload(modes);
            else sof_sampled(!(tx_role && modes.error_passive), pending, active, modes);
          end else if (index < CAN_INTERMISSION_BITS - 1) begin
            index++;
          end else if (tx_role && modes.error_passive) begin
            field = FLD_SUSPEND;
            index = 0;
          end else begin
            field = FLD_IDLE;
            index = 0;
            try_start(pending, active, modes);
          end
          FLD_SUSPEND:
          if (sampled == DOMINANT) begin
            sof_sampled(0, pending, active, modes);
          end else if (index < CAN_SUSPEND_BITS - 1) begin
            index++;
          end else begin
            field = FLD_IDLE;
            index = 0;
            try_start(pending, active, modes);
          end
          FLD_ERR_FLAG, FLD_OVL_FLAG: flag_step(sampled, modes);
          FLD_ERR_WAIT, FLD_OVL_WAIT: wait_step(sampled, modes);
          FLD_ERR_DELIM, FLD_OVL_DELIM: delimiter_step(sampled, modes);
          default: frame_step(sampled, modes);
        endcase
      end
      choose_next_bit(modes);
      result.tx_bit = tx_bit;
      result.tx_enable = tx_enable;
      result.transmitting = tx_role && in_frame(field);
      result.receiving = !tx_role && field >= FLD_ID_A && field <= FLD_EOF;
      result.idle = (field == FLD_IDLE);
      result.integrated = !(field inside {FLD_INTEGRATE, FLD_BUS_OFF});
      result.error_frame = field >= FLD_ERR_FLAG && field <= FLD_OVL_DELIM;
      return result;
    endfunction
  endclass

  // Error counters of ISO 11898-1 fault confinement, fed with a node's events
  class error_counters;
    int tec;
    int rec;
    int idle_sequences;
    bit off;

    function new();
      clear();
    endfunction

    function void clear();
      tec = 0;
      rec = 0;
      idle_sequences = 0;
      off = 0;
    endfunction

    function bit passive();
      return !off && (tec > 127 || rec > 127);
    endfunction

    function bit bus_off();
      return off;
    endfunction

    function void apply(input fc_kind_e kind);
      case (kind)
        FC_TX_ERROR: tec += 8;
        FC_RX_ERROR: rec += 1;
        FC_RX_ERROR_8: rec += 8;
        FC_TX_SUCCESS: if (tec > 0) tec--;
        FC_RX_SUCCESS:
        if (rec > 127) rec = 120;
        else if (rec > 0) rec--;
        FC_IDLE_11:
        if (off) begin
          idle_sequences++;
          if (idle_sequences == 128) clear();
        end
        default: ;
      endcase
      if (rec > 255) rec = 255;
      if (tec > 255 && !off) begin
        off = 1;
        idle_sequences = 0;
      end
    endfunction
  endclass

  // A behavioural node on the bench bus: the protocol, a request queue with retry, its own
  // error counters and logs of what it sent and received
  class can_node;
    string name;
    protocol_engine engine;
    error_counters counters;
    frame_t queue[$];
    bit on_bus;
    bit single_shot;
    bit listen_only;
    bit loopback;
    bit self_rx;
    bit force_passive;
    frame_t received[$];
    frame_t sent[$];
    int lost_count;
    int error_count;
    int fc_count;

    function new(input string node_name);
      name = node_name;
      engine = new();
      counters = new();
      on_bus = 0;
      single_shot = 0;
      listen_only = 0;
      loopback = 0;
      self_rx = 0;
      force_passive = 0;
      lost_count = 0;
      error_count = 0;
      fc_count = 0;
    endfunction

    function node_modes_t modes();
      node_modes_t result;
      result.listen_only = listen_only;
      result.loopback = loopback;
      result.self_rx = self_rx;
      result.error_passive = force_passive || counters.passive();
      result.bus_off = counters.bus_off();
      return result;
    endfunction

    // The level this node puts on the wired-AND bus in the current bit
    function bit drive();
      return engine.tx_enable ? engine.tx_bit : RECESSIVE;
    endfunction

    function step_result_t step(input bit sampled);
      step_result_t result;
      frame_t head;
      head   = (queue.size() > 0) ? queue[0] : '0;
      result = engine.step(sampled, queue.size() > 0 && !on_bus, head, modes());
      if (result.start) on_bus = 1;
      if (result.done) begin
        sent.push_back(queue.pop_front());
        on_bus = 0;
      end
      if (result.lost || result.error) begin
        on_bus = 0;
        if (result.lost) lost_count++;
        else error_count++;
        if (single_shot) void'(queue.pop_front());
      end
      if (result.deliver) received.push_back(result.delivered);
      if (result.fc) begin
        counters.apply(result.fc_kind);
        fc_count++;
      end
      return result;
    endfunction

    function bit busy();
      return queue.size() > 0 || on_bus;
    endfunction
  endclass

endpackage
