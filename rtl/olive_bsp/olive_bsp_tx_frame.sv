// olive_bsp transmit path, two records deep: a holding register on valid/ready and the active
// register that is sent and retried, the serializer that gives the protocol FSM the record bit
// of a position, abort, and one status per request in request order.
module olive_bsp_tx_frame
  import olive_bsp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_single_shot,
    input  logic                     i_tx_valid,
    output logic                     o_tx_ready,
    input  frame_t                   i_tx_frame,
    input  logic                     i_tx_abort,
    output logic                     o_tx_status_valid,
    output tx_status_e               o_tx_status,
    output logic                     o_pending,
    input  field_e                   i_field,
    input  logic       [INDEX_W-1:0] i_index,
    output logic                     o_bit,
    input  logic                     i_start,
    input  logic                     i_done,
    input  logic                     i_lost,
    input  logic                     i_error
);

  localparam frame_t FRAME_EMPTY = '0;
  // Serializer tables: every counted field as a bus-order vector addressed by the bit counter
  localparam int TABLE_W = 2 ** INDEX_W;

  // Holding register
  logic                     hold_valid_r;
  logic                     hold_valid_nxt;
  frame_t                   hold_frame_r;
  frame_t                   hold_frame_nxt;
  logic                     hold_abort_r;
  logic                     hold_abort_nxt;
  // Active register: the request being sent, retried or finished
  logic                     act_valid_r;
  logic                     act_valid_nxt;
  frame_t                   act_frame_r;
  frame_t                   act_frame_nxt;
  logic                     act_abort_r;
  logic                     act_abort_nxt;
  logic                     on_bus_r;
  logic                     on_bus_nxt;
  // Status
  logic                     status_valid_r;
  logic                     status_valid_nxt;
  tx_status_e               status_r;
  tx_status_e               status_nxt;

  logic                     accept;
  logic                     move;
  logic                     act_marked;
  logic                     attempt_end;
  logic                     finish;
  tx_status_e               finish_status;

  logic       [TABLE_W-1:0] id_a_bits;
  logic       [TABLE_W-1:0] id_b_bits;
  logic       [TABLE_W-1:0] dlc_bits;
  logic       [TABLE_W-1:0] data_bits;
  logic                     srr_rtr_bit;

  // A request waits in the holding register until the active register is empty at the start of
  // a clock: accepted in c, held in c+1, active from c+2
  assign accept = i_tx_valid && !hold_valid_r;
  assign move = hold_valid_r && !act_valid_r;

  // An abort marks every request held in its clock; a start in the same clock still goes on the
  // bus, and a request on the bus finishes only at the end of its attempt
  assign act_marked = act_abort_r || i_tx_abort;
  assign attempt_end = on_bus_r && (i_done || i_lost || i_error);

  always_comb begin
    finish = 1'b0;
    finish_status = TXS_SENT;
    if (act_valid_r) begin
      if (on_bus_r) begin
        if (i_done) begin
          finish = 1'b1;
          finish_status = TXS_SENT;
        end else if (i_lost || i_error) begin
          if (act_marked) begin
            finish = 1'b1;
            finish_status = TXS_ABORTED;
          end else if (i_single_shot) begin
            finish = 1'b1;
            finish_status = i_lost ? TXS_LOST : TXS_ERROR;
          end
        end
      end else if (!i_start && act_marked) begin
        finish = 1'b1;
        finish_status = TXS_ABORTED;
      end
    end
  end

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_frame_nxt = hold_frame_r;
    hold_abort_nxt = hold_abort_r;
    act_valid_nxt  = act_valid_r;
    act_frame_nxt  = act_frame_r;
    act_abort_nxt  = act_abort_r;
    on_bus_nxt     = on_bus_r;
    if (accept) begin
      hold_valid_nxt = 1'b1;
      hold_frame_nxt = i_tx_frame;
      hold_abort_nxt = 1'b0;
    end else if (move) begin
      hold_valid_nxt = 1'b0;
      hold_abort_nxt = 1'b0;
    end else if (hold_valid_r && i_tx_abort) begin
      hold_abort_nxt = 1'b1;
    end
    if (move) begin
      act_valid_nxt = 1'b1;
      act_frame_nxt = hold_frame_r;
      act_abort_nxt = hold_abort_r || i_tx_abort;
      on_bus_nxt = 1'b0;
    end else if (finish) begin
      act_valid_nxt = 1'b0;
      act_abort_nxt = 1'b0;
      on_bus_nxt = 1'b0;
    end else if (act_valid_r) begin
      act_abort_nxt = act_marked;
      if (i_start && !on_bus_r) begin
        on_bus_nxt = 1'b1;
      end else if (attempt_end) begin
        // Lost or failed and neither single-shot nor aborted: retried from the next SOF
        on_bus_nxt = 1'b0;
      end
    end
  end

  assign status_valid_nxt = finish;
  assign status_nxt = finish ? finish_status : status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r   <= 1'b0;
      hold_frame_r   <= FRAME_EMPTY;
      hold_abort_r   <= 1'b0;
      act_valid_r    <= 1'b0;
      act_frame_r    <= FRAME_EMPTY;
      act_abort_r    <= 1'b0;
      on_bus_r       <= 1'b0;
      status_valid_r <= 1'b0;
      status_r       <= TXS_SENT;
    end else begin
      hold_valid_r   <= hold_valid_nxt;
      hold_frame_r   <= hold_frame_nxt;
      hold_abort_r   <= hold_abort_nxt;
      act_valid_r    <= act_valid_nxt;
      act_frame_r    <= act_frame_nxt;
      act_abort_r    <= act_abort_nxt;
      on_bus_r       <= on_bus_nxt;
      status_valid_r <= status_valid_nxt;
      status_r       <= status_nxt;
    end
  end

  // Serializer. The tables are wiring of the active record in bus order, so the bit of a
  // position is a mux on the bit counter beside a decode of the field, with no arithmetic on the
  // position, which arrives late in the step. Positions past a field's end read recessive.
  always_comb begin
    id_a_bits = '1;
    id_b_bits = '1;
    dlc_bits  = '1;
    data_bits = '1;
    for (int bit_pos = 0; bit_pos < BASE_ID_W; bit_pos++) begin
      id_a_bits[bit_pos] = act_frame_r.id[ID_W-1-bit_pos];
    end
    for (int bit_pos = 0; bit_pos < EXT_ID_W; bit_pos++) begin
      id_b_bits[bit_pos] = act_frame_r.id[EXT_ID_W-1-bit_pos];
    end
    for (int bit_pos = 0; bit_pos < DLC_W; bit_pos++) begin
      dlc_bits[bit_pos] = act_frame_r.dlc[DLC_W-1-bit_pos];
    end
    for (int byte_pos = 0; byte_pos < DATA_BYTES_MAX; byte_pos++) begin
      for (int bit_pos = 0; bit_pos < BYTE_W; bit_pos++) begin
        data_bits[byte_pos*BYTE_W+bit_pos] = act_frame_r.data[byte_pos][BYTE_W-1-bit_pos];
      end
    end
  end

  // The extended format sends SRR recessive in the base format's RTR place
  assign srr_rtr_bit = act_frame_r.ide ? RECESSIVE : act_frame_r.rtr;

  always_comb begin
    unique case (i_field)
      FLD_SOF: o_bit = DOMINANT;
      FLD_ID_A: o_bit = id_a_bits[i_index];
      FLD_SRR_RTR: o_bit = srr_rtr_bit;
      FLD_IDE: o_bit = act_frame_r.ide;
      FLD_ID_B: o_bit = id_b_bits[i_index];
      FLD_RTR: o_bit = act_frame_r.rtr;
      FLD_R1: o_bit = DOMINANT;
      FLD_R0: o_bit = DOMINANT;
      FLD_DLC: o_bit = dlc_bits[i_index];
      FLD_DATA: o_bit = data_bits[i_index];
      default: o_bit = RECESSIVE;
    endcase
  end

  assign o_tx_ready = !hold_valid_r;
  assign o_tx_status_valid = status_valid_r;
  assign o_tx_status = status_r;
  assign o_pending = act_valid_r && !act_abort_r && !on_bus_r;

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

  localparam int OUTSTANDING_W = 2;
  localparam logic [OUTSTANDING_W-1:0] QUEUE_DEPTH = OUTSTANDING_W'(2);

  logic [OUTSTANDING_W-1:0] chk_outstanding_r;

  // Requests accepted and not yet finished, counted from the handshake and the status alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_outstanding_r <= '0;
    end else begin
      chk_outstanding_r <= chk_outstanding_r + OUTSTANDING_W'(i_tx_valid && o_tx_ready) -
          OUTSTANDING_W'(o_tx_status_valid);
    end
  end

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // Ready is low exactly while the holding register is full
  a_ready_is_empty : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_ready == !hold_valid_r)
  else $error("transmit ready disagrees with the holding register");

  // A status only for a held request, at most two held
  a_status_for_request : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_status_valid |-> (chk_outstanding_r != '0))
  else $error("transmit status without a held request");

  a_queue_depth : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    chk_outstanding_r <= QUEUE_DEPTH)
  else $error("more than two transmit requests held");

  // Every request held is in one of the two registers
  a_held_in_registers : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (chk_outstanding_r - OUTSTANDING_W'(o_tx_status_valid)) ==
      (OUTSTANDING_W'(hold_valid_r) + OUTSTANDING_W'(act_valid_r)))
  else $error("transmit requests held disagree with the registers");

  // The records stay as accepted while held: a frame is never changed under the serializer
  a_hold_stable : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (hold_valid_r && !move) |=> $stable(hold_frame_r))
  else $error("holding record changed while held");

  a_active_stable : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (act_valid_r && !finish) |=> $stable(act_frame_r))
  else $error("active record changed while held");

  // An attempt starts only for a pending request and ends only while it is on the bus
  a_start_pending : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_start |-> o_pending)
  else $error("attempt started without a pending request");

  a_end_on_bus : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_done || i_lost || i_error) |-> (act_valid_r && on_bus_r))
  else $error("attempt ended while no request was on the bus");

  // At most one attempt strobe at a time
  a_one_attempt_strobe : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    $onehot0({i_start, i_done, i_lost, i_error}))
  else $error("two attempt strobes in one clock");

  // A request on the bus is in the active register
  a_on_bus_active : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    on_bus_r |-> act_valid_r)
  else $error("on the bus without an active request");

  // A marked request off the bus never stays: it finishes in the clock it is seen
  a_marked_finishes : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (act_valid_r && act_abort_r && !on_bus_r) |-> finish)
  else $error("aborted request left in the active register");

  // verilog_format: on
`endif

endmodule
