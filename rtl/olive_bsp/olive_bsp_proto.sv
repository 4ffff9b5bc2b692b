// olive_bsp protocol FSM: field sequencer and bit counter, next bit and enable, arbitration, error
// detection and signalling, overload, suspend, integration, bus-off, fault-confinement events and
// captures. The whole decision is one combinational step in the sample-point clock.
module olive_bsp_proto
  import olive_bsp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_sample_point,
    input  logic                      i_sampled_bit,
    input  logic                      i_listen_only,
    input  logic                      i_loopback,
    input  logic                      i_self_rx,
    input  logic                      i_error_passive,
    input  logic                      i_bus_off,
    input  logic                      i_stuff_bit,
    input  logic                      i_stuff_error,
    input  logic                      i_next_stuff,
    input  logic                      i_stuff_value,
    input  logic                      i_crc_next_msb,
    input  logic                      i_crc_zero,
    input  logic                      i_tx_pending,
    input  logic                      i_tx_field_bit,
    output logic                      o_tx_bit,
    output logic                      o_tx_enable,
    output logic                      o_frame_sof,
    output logic                      o_stuff_last,
    output logic                      o_frame_clear,
    output logic                      o_crc_shift,
    output field_e                    o_next_field,
    output logic      [  INDEX_W-1:0] o_next_index,
    output field_e                    o_field,
    output logic      [  INDEX_W-1:0] o_index,
    output logic                      o_rx_store,
    output logic                      o_rx_deliver,
    output logic                      o_tx_start,
    output logic                      o_tx_done,
    output logic                      o_tx_lost,
    output logic                      o_tx_error,
    output logic                      o_sof,
    output logic                      o_eof,
    output logic                      o_arb_lost_valid,
    output logic      [ARB_POS_W-1:0] o_arb_lost_pos,
    output logic                      o_err_valid,
    output err_kind_e                 o_err_kind,
    output logic                      o_err_tx,
    output field_e                    o_err_field,
    output logic      [  INDEX_W-1:0] o_err_index,
    output logic                      o_fc_valid,
    output fc_kind_e                  o_fc_kind,
    output logic                      o_transmitting,
    output logic                      o_receiving,
    output logic                      o_idle,
    output logic                      o_integrated,
    output logic                      o_error_frame
);

  // Last bit counter value of each counted field or state
  localparam logic [INDEX_W-1:0] ID_A_LAST = INDEX_W'(BASE_ID_W - 1);
  localparam logic [INDEX_W-1:0] ID_B_LAST = INDEX_W'(EXT_ID_W - 1);
  localparam logic [INDEX_W-1:0] DLC_LAST = INDEX_W'(DLC_W - 1);
  localparam logic [INDEX_W-1:0] CRC_LAST = INDEX_W'(CRC_W - 1);
  localparam logic [INDEX_W-1:0] EOF_LAST = INDEX_W'(EOF_BITS - 1);
  localparam logic [INDEX_W-1:0] EOF_RX_VALID = INDEX_W'(EOF_BITS - 2);
  localparam logic [INDEX_W-1:0] INTERMISSION_LAST = INDEX_W'(INTERMISSION_BITS - 1);
  localparam logic [INDEX_W-1:0] SUSPEND_LAST = INDEX_W'(SUSPEND_BITS - 1);
  localparam logic [INDEX_W-1:0] FLAG_COMPLETE = INDEX_W'(FLAG_BITS);
  localparam logic [INDEX_W-1:0] DELIM_LAST = INDEX_W'(DELIM_BITS - 2);
  localparam logic [INDEX_W-1:0] INTEGRATION_LAST = INDEX_W'(INTEGRATION_BITS - 1);
  localparam logic [INDEX_W-1:0] IDLE_RUN_LAST = INDEX_W'(IDLE_RUN_BITS - 1);
  localparam logic [INDEX_W-1:0] WAIT_LAST = INDEX_W'(DOMINANT_SEQUENCE - 1);
  localparam logic [2:0] BYTE_LAST_BIT = 3'(BYTE_W - 1);
  localparam logic [DLC_W-1:0] DLC_BYTES_MAX = DLC_W'(DATA_BYTES_MAX);
  // Arbitration-lost positions of the single-bit arbitration fields
  localparam logic [ARB_POS_W-1:0] ARB_POS_SRR_RTR = ARB_POS_W'(BASE_ID_W);
  localparam logic [ARB_POS_W-1:0] ARB_POS_IDE = ARB_POS_W'(BASE_ID_W + 1);
  localparam logic [ARB_POS_W-1:0] ARB_POS_ID_B = ARB_POS_W'(BASE_ID_W + 2);
  localparam logic [ARB_POS_W-1:0] ARB_POS_RTR = ARB_POS_W'(BASE_ID_W + 2 + EXT_ID_W);

  // Protocol state
  field_e                    field_r;
  field_e                    field_nxt;
  logic      [  INDEX_W-1:0] index_r;
  logic      [  INDEX_W-1:0] index_nxt;
  logic                      role_tx_r;
  logic                      role_tx_nxt;
  logic                      tx_bit_r;
  logic                      tx_bit_nxt;
  logic                      tx_enable_r;
  logic                      tx_enable_nxt;
  logic                      flag_passive_r;
  logic                      flag_passive_nxt;
  logic                      flag_prev_r;
  logic                      flag_prev_nxt;
  logic                      wait_first_r;
  logic                      wait_first_nxt;
  logic                      ack_defer_r;
  logic                      ack_defer_nxt;
  logic                      crc_error_r;
  logic                      crc_error_nxt;
  logic                      rtr_r;
  logic                      rtr_nxt;
  logic      [    DLC_W-1:0] dlc_r;
  logic      [    DLC_W-1:0] dlc_nxt;
  logic      [          2:0] data_last_byte_r;
  logic      [          2:0] data_last_byte_nxt;

  // Host-side strobes and captures
  logic                      sof_r;
  logic                      eof_r;
  logic                      eof_nxt;
  logic                      arb_lost_valid_r;
  logic      [ARB_POS_W-1:0] arb_lost_pos_r;
  logic      [ARB_POS_W-1:0] arb_lost_pos_nxt;
  logic                      err_valid_r;
  err_kind_e                 err_kind_r;
  err_kind_e                 err_kind_nxt;
  logic                      err_tx_r;
  field_e                    err_field_r;
  logic      [  INDEX_W-1:0] err_index_r;
  logic                      fc_valid_r;
  fc_kind_e                  fc_kind_r;
  fc_kind_e                  fc_kind_nxt;

  // Step decisions
  logic                      step;
  logic                      bit_value;
  logic                      sampled_dominant;
  logic                      sent_recessive;
  logic                      mismatch;
  logic                      in_frame;
  logic                      in_arbitration;
  logic                      stuff_in_arbitration;
  logic                      frame_bit;
  logic                      attempt;
  logic                      may_transmit;
  logic                      bus_off_entry;
  logic                      sof_sampled;
  logic                      sof_joined;
  logic                      sof_decided;
  logic                      loss;
  logic                      arb_stuff_error;
  logic                      ack_masked;
  logic                      bit_error;
  logic                      form_error;
  logic                      ack_error;
  logic                      crc_report;
  logic                      frame_error;
  logic                      flag_bit_error;
  logic                      delim_form_error;
  logic                      any_error;
  logic                      overload;
  logic                      active_flag;
  logic                      new_flag_passive;
  logic                      ack_due;
  logic                      rx_valid_point;
  logic                      tx_valid_point;
  logic      [    DLC_W-1:0] dlc_received;
  logic      [    DLC_W-1:0] data_bytes;
  logic                      data_last;

  // Fault-confinement rules, each computed on its own
  logic                      fc_tx_error_detect;
  logic                      fc_rx_error_detect;
  logic                      fc_flag_error;
  logic                      fc_ack_deferred;
  logic                      fc_first_after_flag;
  logic                      fc_dominant_sequence;
  logic                      fc_tx_success;
  logic                      fc_rx_success;
  logic                      fc_idle_11;
  logic      [          8:0] fc_due;

  assign step = i_sample_point;
  assign bit_value = i_sampled_bit;
  assign sampled_dominant = (bit_value == DOMINANT);
  assign sent_recessive = (tx_bit_r == RECESSIVE);
  assign mismatch = tx_enable_r && (tx_bit_r != bit_value);
  assign in_frame = (field_r >= FLD_SOF) && (field_r <= FLD_EOF);
  assign in_arbitration = (field_r == FLD_ID_A) || (field_r == FLD_SRR_RTR) ||
      (field_r == FLD_IDE) || (field_r == FLD_ID_B) || (field_r == FLD_RTR);
  // A stuff bit lies before the RTR bit when the next frame bit is an identifier, SRR or RTR bit.
  // A recessive stuff bit in front of IDE exists only in a base frame, after its RTR bit.
  assign stuff_in_arbitration = in_arbitration && (field_r != FLD_IDE);
  assign frame_bit = in_frame && !i_stuff_bit;
  assign attempt = role_tx_r && in_frame;
  assign may_transmit = !i_bus_off && !i_listen_only;
  assign bus_off_entry = i_bus_off && (field_r != FLD_BUS_OFF);

  // Start of frame: sampled in idle, suspend or the third intermission bit; joined as
  // transmitter with a request pending, except in suspend
  assign sof_sampled = sampled_dominant && !i_bus_off && ((field_r == FLD_IDLE) ||
      (field_r == FLD_SUSPEND) || ((field_r == FLD_INTERMISSION) && (index_r == INTERMISSION_LAST)));
  assign sof_joined = sof_sampled && may_transmit && i_tx_pending && (field_r != FLD_SUSPEND) &&
      !((field_r == FLD_INTERMISSION) && role_tx_r && i_error_passive);
  assign sof_decided = !sampled_dominant && may_transmit && i_tx_pending && (
      ((field_r == FLD_INTEGRATE) && (index_r == INTEGRATION_LAST)) || (field_r == FLD_IDLE) ||
      ((field_r == FLD_INTERMISSION) && (index_r == INTERMISSION_LAST) &&
       !(role_tx_r && i_error_passive)) || ((field_r == FLD_SUSPEND) && (index_r == SUSPEND_LAST)));

  // Frame errors. Recessive sent and dominant sampled is arbitration loss on an arbitration bit,
  // normal in the transmitter's ACK slot, and a stuff error on a stuff bit before the RTR bit.
  assign loss = attempt && !i_stuff_bit && in_arbitration && tx_enable_r && sent_recessive &&
      sampled_dominant;
  assign arb_stuff_error = attempt && i_stuff_bit && stuff_in_arbitration && tx_enable_r &&
      sent_recessive && sampled_dominant;
  assign ack_masked = role_tx_r && (field_r == FLD_ACK_SLOT) && !i_stuff_bit && sent_recessive;
  assign bit_error = in_frame && mismatch && !loss && !arb_stuff_error && !ack_masked;
  assign form_error = frame_bit && sampled_dominant && ((field_r == FLD_CRC_DELIM) ||
      (field_r == FLD_ACK_DELIM) || ((field_r == FLD_EOF) && (index_r <= EOF_RX_VALID)));
  assign ack_error = attempt && !i_stuff_bit && (field_r == FLD_ACK_SLOT) && !sampled_dominant &&
      !i_loopback;
  assign crc_report = (field_r == FLD_ACK_DELIM) && crc_error_r;
  assign frame_error = in_frame && (arb_stuff_error || bit_error || i_stuff_error || crc_report ||
      form_error || ack_error);

  // Errors inside error and overload frames
  assign active_flag = ((field_r == FLD_ERR_FLAG) || (field_r == FLD_OVL_FLAG)) && !flag_passive_r;
  assign flag_bit_error = active_flag && !sampled_dominant;
  assign delim_form_error = ((field_r == FLD_ERR_DELIM) || (field_r == FLD_OVL_DELIM)) &&
      (index_r < DELIM_LAST) && sampled_dominant;
  assign any_error = step && !i_bus_off && (frame_error || flag_bit_error || delim_form_error);
  assign new_flag_passive = i_error_passive || i_listen_only;

  // Overload conditions (ISO 11898-1, overload frame)
  assign overload = step && !i_bus_off && !any_error && sampled_dominant && (
      ((field_r == FLD_INTERMISSION) && (index_r < INTERMISSION_LAST)) ||
      ((field_r == FLD_EOF) && (index_r == EOF_LAST) && !role_tx_r) ||
      (((field_r == FLD_ERR_DELIM) || (field_r == FLD_OVL_DELIM)) && (index_r == DELIM_LAST)));

  // Frame validity: receiver at the next-to-last EOF bit, transmitter at the last
  assign rx_valid_point = step && !i_bus_off && !role_tx_r && (field_r == FLD_EOF) &&
      (index_r == EOF_RX_VALID) && !sampled_dominant;
  assign tx_valid_point = step && !i_bus_off && attempt && (field_r == FLD_EOF) &&
      (index_r == EOF_LAST) && !sampled_dominant;

  // A receiver acknowledges a frame whose CRC delimiter and CRC check are good
  assign ack_due = !role_tx_r && !i_listen_only && (field_r == FLD_CRC_DELIM) && !i_stuff_bit &&
      !sampled_dominant && i_crc_zero;

  // Data length from the received RTR and DLC, in the step of the last DLC bit
  assign dlc_received = {dlc_r[DLC_W-2:0], bit_value};
  assign data_bytes = rtr_r ? '0 : ((dlc_received > DLC_BYTES_MAX) ? DLC_BYTES_MAX : dlc_received);
  assign data_last = (index_r[5:3] == data_last_byte_r) && (index_r[2:0] == BYTE_LAST_BIT);

  // Next position, next bit and the frame state
  always_comb begin
    field_nxt = field_r;
    index_nxt = index_r;
    role_tx_nxt = role_tx_r;
    tx_bit_nxt = tx_bit_r;
    tx_enable_nxt = tx_enable_r;
    flag_passive_nxt = flag_passive_r;
    flag_prev_nxt = flag_prev_r;
    wait_first_nxt = wait_first_r;
    ack_defer_nxt = ack_defer_r;
    crc_error_nxt = crc_error_r;
    rtr_nxt = rtr_r;
    dlc_nxt = dlc_r;
    data_last_byte_nxt = data_last_byte_r;
    if (step) begin
      tx_bit_nxt = RECESSIVE;
      tx_enable_nxt = 1'b0;
      if (i_bus_off) begin
        role_tx_nxt = 1'b0;
        ack_defer_nxt = 1'b0;
        crc_error_nxt = 1'b0;
        field_nxt = FLD_BUS_OFF;
        // Count from the bit after the entry; every eleventh recessive bit restarts the count
        if (bus_off_entry || sampled_dominant || (index_r == IDLE_RUN_LAST)) begin
          index_nxt = '0;
        end else begin
          index_nxt = index_r + 1'b1;
        end
      end else if (any_error) begin
        field_nxt = FLD_ERR_FLAG;
        index_nxt = '0;
        flag_passive_nxt = new_flag_passive;
        crc_error_nxt = 1'b0;
        ack_defer_nxt = ack_error && i_error_passive;
        tx_bit_nxt = new_flag_passive ? RECESSIVE : DOMINANT;
        tx_enable_nxt = !new_flag_passive;
      end else if (overload) begin
        field_nxt = FLD_OVL_FLAG;
        index_nxt = '0;
        flag_passive_nxt = i_listen_only;
        tx_bit_nxt = i_listen_only ? RECESSIVE : DOMINANT;
        tx_enable_nxt = !i_listen_only;
      end else begin
        unique case (field_r)
          FLD_INTEGRATE: begin
            role_tx_nxt = 1'b0;
            if (sampled_dominant) begin
              index_nxt = '0;
            end else if (index_r == INTEGRATION_LAST) begin
              field_nxt = FLD_IDLE;
              index_nxt = '0;
            end else begin
              index_nxt = index_r + 1'b1;
            end
          end
          FLD_BUS_OFF: begin
            field_nxt = FLD_INTEGRATE;
            index_nxt = '0;
          end
          FLD_IDLE, FLD_SUSPEND, FLD_INTERMISSION: begin
            if (sof_sampled) begin
              field_nxt   = FLD_ID_A;
              index_nxt   = '0;
              role_tx_nxt = sof_joined;
            end else if ((field_r == FLD_IDLE) ||
                         ((field_r == FLD_SUSPEND) && (index_r == SUSPEND_LAST))) begin
              field_nxt = FLD_IDLE;
              index_nxt = '0;
            end else if ((field_r == FLD_INTERMISSION) && (index_r == INTERMISSION_LAST)) begin
              field_nxt = (role_tx_r && i_error_passive) ? FLD_SUSPEND : FLD_IDLE;
              index_nxt = '0;
            end else begin
              index_nxt = index_r + 1'b1;
            end
          end
          FLD_ERR_FLAG, FLD_OVL_FLAG: begin
            if (flag_passive_r) begin
              // A passive flag is complete after six equal consecutive bits from its start
              flag_prev_nxt = bit_value;
              if ((index_r == '0) || (bit_value == flag_prev_r)) begin
                index_nxt = index_r + 1'b1;
              end else begin
                index_nxt = INDEX_W'(1);
              end
              if (sampled_dominant) begin
                ack_defer_nxt = 1'b0;
              end
            end else begin
              index_nxt = index_r + 1'b1;
            end
            if (index_nxt == FLAG_COMPLETE) begin
              field_nxt = (field_r == FLD_ERR_FLAG) ? FLD_ERR_WAIT : FLD_OVL_WAIT;
              index_nxt = '0;
              wait_first_nxt = (field_r == FLD_ERR_FLAG);
              ack_defer_nxt = 1'b0;
            end else if (!flag_passive_r) begin
              tx_bit_nxt = DOMINANT;
              tx_enable_nxt = 1'b1;
            end
          end
          FLD_ERR_WAIT, FLD_OVL_WAIT: begin
            wait_first_nxt = 1'b0;
            if (sampled_dominant) begin
              index_nxt = (index_r == WAIT_LAST) ? '0 : index_r + 1'b1;
            end else begin
              field_nxt = (field_r == FLD_ERR_WAIT) ? FLD_ERR_DELIM : FLD_OVL_DELIM;
              index_nxt = '0;
            end
          end
          FLD_ERR_DELIM, FLD_OVL_DELIM: begin
            if (index_r == DELIM_LAST) begin
              field_nxt = FLD_INTERMISSION;
              index_nxt = '0;
            end else begin
              index_nxt = index_r + 1'b1;
            end
          end
          default: begin
            // Frame fields. A stuff bit holds the position; a loss makes the node a receiver.
            if (loss) begin
              role_tx_nxt = 1'b0;
            end
            if (!i_stuff_bit) begin
              index_nxt = index_r + 1'b1;
              unique case (field_r)
                FLD_SOF: begin
                  field_nxt = FLD_ID_A;
                  index_nxt = '0;
                end
                FLD_ID_A: begin
                  if (index_r == ID_A_LAST) begin
                    field_nxt = FLD_SRR_RTR;
                    index_nxt = '0;
                  end
                end
                FLD_SRR_RTR: begin
                  rtr_nxt   = bit_value;
                  field_nxt = FLD_IDE;
                  index_nxt = '0;
                end
                FLD_IDE: begin
                  field_nxt = sampled_dominant ? FLD_R0 : FLD_ID_B;
                  index_nxt = '0;
                end
                FLD_ID_B: begin
                  if (index_r == ID_B_LAST) begin
                    field_nxt = FLD_RTR;
                    index_nxt = '0;
                  end
                end
                FLD_RTR: begin
                  rtr_nxt   = bit_value;
                  field_nxt = FLD_R1;
                  index_nxt = '0;
                end
                FLD_R1: begin
                  field_nxt = FLD_R0;
                  index_nxt = '0;
                end
                FLD_R0: begin
                  field_nxt = FLD_DLC;
                  index_nxt = '0;
                end
                FLD_DLC: begin
                  dlc_nxt = dlc_received;
                  if (index_r == DLC_LAST) begin
                    field_nxt = (data_bytes == '0) ? FLD_CRC : FLD_DATA;
                    index_nxt = '0;
                    data_last_byte_nxt = 3'(data_bytes - 1'b1);
                  end
                end
                FLD_DATA: begin
                  if (data_last) begin
                    field_nxt = FLD_CRC;
                    index_nxt = '0;
                  end
                end
                FLD_CRC: begin
                  if (index_r == CRC_LAST) begin
                    field_nxt = FLD_CRC_DELIM;
                    index_nxt = '0;
                  end
                end
                FLD_CRC_DELIM: begin
                  crc_error_nxt = !i_crc_zero;
                  field_nxt = FLD_ACK_SLOT;
                  index_nxt = '0;
                end
                FLD_ACK_SLOT: begin
                  field_nxt = FLD_ACK_DELIM;
                  index_nxt = '0;
                end
                FLD_ACK_DELIM: begin
                  field_nxt = FLD_EOF;
                  index_nxt = '0;
                end
                FLD_EOF: begin
                  if (index_r == EOF_LAST) begin
                    field_nxt = FLD_INTERMISSION;
                    index_nxt = '0;
                  end
                end
                default: begin
                  field_nxt = FLD_INTEGRATE;
                  index_nxt = '0;
                end
              endcase
            end
          end
        endcase
        // Start of an own frame: SOF in the next bit
        if (sof_decided) begin
          field_nxt   = FLD_SOF;
          index_nxt   = '0;
          role_tx_nxt = 1'b1;
        end
        // The next bit of a transmitter in a frame, and a receiver's ACK
        if ((sof_decided || role_tx_nxt) && (field_nxt >= FLD_SOF) && (field_nxt <= FLD_EOF)) begin
          tx_enable_nxt = 1'b1;
          if (sof_decided) begin
            tx_bit_nxt = DOMINANT;
          end else if (i_next_stuff) begin
            tx_bit_nxt = i_stuff_value;
          end else if (field_nxt <= FLD_DATA) begin
            tx_bit_nxt = i_tx_field_bit;
          end else if (field_nxt == FLD_CRC) begin
            tx_bit_nxt = i_crc_next_msb;
          end else begin
            tx_bit_nxt = RECESSIVE;
          end
        end else if (ack_due) begin
          tx_bit_nxt = DOMINANT;
          tx_enable_nxt = 1'b1;
        end
      end
      if (i_listen_only) begin
        tx_bit_nxt = RECESSIVE;
        tx_enable_nxt = 1'b0;
      end
    end
  end

  // Fault-confinement rules (ISO 11898-1, fault confinement), with its two transmitter exceptions
  assign fc_tx_error_detect = any_error && role_tx_r && !flag_bit_error && !arb_stuff_error &&
      !(ack_error && i_error_passive);
  assign fc_rx_error_detect = any_error && !role_tx_r && !flag_bit_error;
  assign fc_flag_error = any_error && flag_bit_error;
  assign fc_ack_deferred = step && !i_bus_off && ack_defer_r && flag_passive_r &&
      (field_r == FLD_ERR_FLAG) && sampled_dominant;
  assign fc_first_after_flag = step && !i_bus_off && wait_first_r && !role_tx_r &&
      (field_r == FLD_ERR_WAIT) && sampled_dominant;
  assign fc_dominant_sequence = step && !i_bus_off && ((field_r == FLD_ERR_WAIT) ||
      (field_r == FLD_OVL_WAIT)) && sampled_dominant && (index_r == WAIT_LAST);
  assign fc_tx_success = tx_valid_point && !any_error;
  assign fc_rx_success = step && !i_bus_off && !role_tx_r && (field_r == FLD_ACK_SLOT) &&
      !i_stuff_bit && tx_enable_r && !sent_recessive && sampled_dominant;
  assign fc_idle_11 = step && i_bus_off && !bus_off_entry && !sampled_dominant &&
      (index_r == IDLE_RUN_LAST);
  assign fc_due = {
    fc_tx_error_detect,
    fc_rx_error_detect,
    fc_flag_error,
    fc_ack_deferred,
    fc_first_after_flag,
    fc_dominant_sequence,
    fc_tx_success,
    fc_rx_success,
    fc_idle_11
  };

  always_comb begin
    fc_kind_nxt = FC_NONE;
    if (fc_tx_error_detect || fc_ack_deferred || (fc_flag_error && role_tx_r) ||
        (fc_dominant_sequence && role_tx_r)) begin
      fc_kind_nxt = FC_TX_ERROR;
    end else if (fc_flag_error || fc_first_after_flag || fc_dominant_sequence) begin
      fc_kind_nxt = FC_RX_ERROR_8;
    end else if (fc_rx_error_detect) begin
      fc_kind_nxt = FC_RX_ERROR;
    end else if (fc_tx_success) begin
      fc_kind_nxt = FC_TX_SUCCESS;
    end else if (fc_rx_success) begin
      fc_kind_nxt = FC_RX_SUCCESS;
    end else if (fc_idle_11) begin
      fc_kind_nxt = FC_IDLE_11;
    end
    if (i_listen_only) begin
      fc_kind_nxt = FC_NONE;
    end
  end

  // Error-code capture: the arbitration stuff case, then bit over stuff, a pending CRC error at
  // the ACK delimiter over form, then form and ACK
  always_comb begin
    err_kind_nxt = ERR_NONE;
    if (arb_stuff_error && in_frame) begin
      err_kind_nxt = ERR_STUFF;
    end else if ((bit_error && in_frame) || flag_bit_error) begin
      err_kind_nxt = ERR_BIT;
    end else if (i_stuff_error && in_frame) begin
      err_kind_nxt = ERR_STUFF;
    end else if (crc_report) begin
      err_kind_nxt = ERR_CRC;
    end else if (form_error || delim_form_error) begin
      err_kind_nxt = ERR_FORM;
    end else if (ack_error) begin
      err_kind_nxt = ERR_ACK;
    end
  end

  always_comb begin
    unique case (field_r)
      FLD_SRR_RTR: arb_lost_pos_nxt = ARB_POS_SRR_RTR;
      FLD_IDE: arb_lost_pos_nxt = ARB_POS_IDE;
      FLD_ID_B: arb_lost_pos_nxt = ARB_POS_ID_B + ARB_POS_W'(index_r);
      FLD_RTR: arb_lost_pos_nxt = ARB_POS_RTR;
      default: arb_lost_pos_nxt = ARB_POS_W'(index_r);
    endcase
  end

  assign eof_nxt = step && !i_bus_off && (field_r == FLD_EOF) && (index_r == EOF_LAST) &&
      !i_stuff_bit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r <= FLD_INTEGRATE;
      index_r <= '0;
      role_tx_r <= 1'b0;
      tx_bit_r <= RECESSIVE;
      tx_enable_r <= 1'b0;
      flag_passive_r <= 1'b0;
      flag_prev_r <= RECESSIVE;
      wait_first_r <= 1'b0;
      ack_defer_r <= 1'b0;
      crc_error_r <= 1'b0;
      rtr_r <= 1'b0;
      dlc_r <= '0;
      data_last_byte_r <= '0;
      sof_r <= 1'b0;
      eof_r <= 1'b0;
      arb_lost_valid_r <= 1'b0;
      arb_lost_pos_r <= '0;
      err_valid_r <= 1'b0;
      err_kind_r <= ERR_NONE;
      err_tx_r <= 1'b0;
      err_field_r <= FLD_INTEGRATE;
      err_index_r <= '0;
      fc_valid_r <= 1'b0;
      fc_kind_r <= FC_NONE;
    end else begin
      field_r <= field_nxt;
      index_r <= index_nxt;
      role_tx_r <= role_tx_nxt;
      tx_bit_r <= tx_bit_nxt;
      tx_enable_r <= tx_enable_nxt;
      flag_passive_r <= flag_passive_nxt;
      flag_prev_r <= flag_prev_nxt;
      wait_first_r <= wait_first_nxt;
      ack_defer_r <= ack_defer_nxt;
      crc_error_r <= crc_error_nxt;
      rtr_r <= rtr_nxt;
      dlc_r <= dlc_nxt;
      data_last_byte_r <= data_last_byte_nxt;
      sof_r <= o_frame_sof;
      eof_r <= eof_nxt;
      arb_lost_valid_r <= o_tx_lost;
      if (o_tx_lost) begin
        arb_lost_pos_r <= arb_lost_pos_nxt;
      end
      err_valid_r <= any_error;
      if (any_error) begin
        err_kind_r <= err_kind_nxt;
        err_tx_r <= role_tx_r;
        err_field_r <= field_r;
        err_index_r <= index_r;
      end
      fc_valid_r <= (fc_kind_nxt != FC_NONE);
      if (fc_kind_nxt != FC_NONE) begin
        fc_kind_r <= fc_kind_nxt;
      end
    end
  end

  // Unit strobes in the step clock
  assign o_frame_sof = step && !i_bus_off && (((field_r == FLD_SOF) && sampled_dominant) || sof_sampled);
  assign o_stuff_last = step && (field_r == FLD_CRC) && (index_r == CRC_LAST) && !i_stuff_bit;
  assign o_frame_clear = any_error || (step && bus_off_entry);
  assign o_crc_shift = step && (o_frame_sof ||
      (!i_stuff_bit && (field_r >= FLD_ID_A) && (field_r <= FLD_CRC)));
  assign o_next_field = field_nxt;
  assign o_next_index = index_nxt;
  assign o_field = field_r;
  assign o_index = index_r;
  assign o_rx_store = step && !i_stuff_bit && (field_r >= FLD_ID_A) && (field_r <= FLD_DATA);
  assign o_rx_deliver = rx_valid_point || (tx_valid_point && (i_loopback || i_self_rx));
  assign o_tx_start = step && !i_bus_off && !any_error && !overload && (sof_decided || sof_joined);
  assign o_tx_done = tx_valid_point && !any_error;
  assign o_tx_lost = step && !i_bus_off && loss;
  assign o_tx_error = step && attempt && (i_bus_off || any_error);

  // Outputs
  assign o_tx_bit = tx_bit_r;
  assign o_tx_enable = tx_enable_r;
  assign o_sof = sof_r;
  assign o_eof = eof_r;
  assign o_arb_lost_valid = arb_lost_valid_r;
  assign o_arb_lost_pos = arb_lost_pos_r;
  assign o_err_valid = err_valid_r;
  assign o_err_kind = err_kind_r;
  assign o_err_tx = err_tx_r;
  assign o_err_field = err_field_r;
  assign o_err_index = err_index_r;
  assign o_fc_valid = fc_valid_r;
  assign o_fc_kind = fc_kind_r;
  assign o_transmitting = role_tx_r && (field_r >= FLD_SOF) && (field_r <= FLD_EOF);
  assign o_receiving = !role_tx_r && (field_r >= FLD_ID_A) && (field_r <= FLD_EOF);
  assign o_idle = (field_r == FLD_IDLE);
  assign o_integrated = (field_r != FLD_INTEGRATE) && (field_r != FLD_BUS_OFF);
  assign o_error_frame = (field_r >= FLD_ERR_FLAG) && (field_r <= FLD_OVL_DELIM);

  // The first counted dominant sequence ends at the bit after the tolerated ones
  if (DOMINANT_SEQUENCE != DOMINANT_TOLERATED + 1) begin : g_dominant_sequence_check
    $error("DOMINANT_SEQUENCE must be DOMINANT_TOLERATED + 1");
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks start with the first reset: before it the state is whatever power-up left
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // At most one fault-confinement rule is due per bit
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(fc_due))
  else $error("two fault-confinement events due in one bit: %b", fc_due);
  // At most one attempt strobe per bit
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      {o_tx_start, o_tx_done, o_tx_lost, o_tx_error}
  ))
  else $error("two attempt strobes in one bit");
  // Listen-only, integration and bus-off never drive the bus
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (step && (i_listen_only || i_bus_off)) |=> !tx_enable_r)
  else $error("bus driven in listen-only or bus-off");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    ((field_r == FLD_INTEGRATE) || (field_r == FLD_BUS_OFF)) |-> !tx_enable_r)
  else $error("bus driven while integrating or bus-off");
  // No delivery without integration, no event in listen-only or integration
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_rx_deliver |-> ((field_r == FLD_EOF) && !i_bus_off))
  else $error("delivery outside the end of frame");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (step && (i_listen_only || (field_r == FLD_INTEGRATE))) |=> !fc_valid_r)
  else $error("fault-confinement event in listen-only or integration");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (step && (field_r == FLD_BUS_OFF)) |=> (!fc_valid_r || (fc_kind_r == FC_IDLE_11)))
  else $error("event other than 11 recessive bits in bus-off");
  // The state moves only in a step
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !step |=> ($stable(
      field_r
  ) && $stable(
      index_r
  ) && $stable(
      tx_bit_r
  ) && $stable(
      tx_enable_r
  )))
  else $error("protocol state changed between sample points");
  // A start needs a pending request
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_tx_start |-> i_tx_pending)
  else $error("attempt started without a pending request");
`endif

endmodule
