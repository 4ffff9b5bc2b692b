// Reference model of olive_bsp_top for the top bench, from the olive_bsp specification: the
// protocol of a behavioural node plus the host side (two-deep transmit path, status, abort,
// receive register, overrun) clock by clock, predicting every output for the next clock.
`timescale 1ns / 1ps
package olive_bsp_tb_ref_pkg;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;
  import olive_bsp_tb_node_pkg::*;

  // Inputs of olive_bsp_top in one clock
  typedef struct {
    bit rst_n;
    bit sample_point;
    bit sampled_bit;
    bit bit_error;
    bit tx_point;
    bit listen_only;
    bit loopback;
    bit self_rx;
    bit single_shot;
    bit error_passive;
    bit bus_off;
    bit tx_valid;
    frame_t tx_frame;
    bit tx_abort;
    bit rx_ready;
  } dut_inputs_t;

  // Outputs of olive_bsp_top in one clock
  typedef struct {
    bit tx_bit;
    bit tx_enable;
    bit tx_ready;
    bit tx_status_valid;
    tx_status_e tx_status;
    bit rx_valid;
    frame_t rx_frame;
    bit rx_overrun;
    bit arb_lost_valid;
    logic [ARB_POS_W-1:0] arb_lost_pos;
    bit err_valid;
    err_kind_e err_kind;
    bit err_tx;
    field_e err_field;
    logic [INDEX_W-1:0] err_index;
    bit fc_valid;
    fc_kind_e fc_kind;
    bit sof;
    bit eof;
    bit transmitting;
    bit receiving;
    bit idle;
    bit integrated;
    bit error_frame;
  } dut_outputs_t;

  // Output values after a clock with reset low
  function automatic dut_outputs_t reset_outputs();
    dut_outputs_t out;
    out.tx_bit = RECESSIVE;
    out.tx_enable = 0;
    out.tx_ready = 1;
    out.tx_status_valid = 0;
    out.tx_status = TXS_SENT;
    out.rx_valid = 0;
    out.rx_frame = '0;
    out.rx_overrun = 0;
    out.arb_lost_valid = 0;
    out.arb_lost_pos = '0;
    out.err_valid = 0;
    out.err_kind = ERR_NONE;
    out.err_tx = 0;
    out.err_field = FLD_INTEGRATE;
    out.err_index = '0;
    out.fc_valid = 0;
    out.fc_kind = FC_NONE;
    out.sof = 0;
    out.eof = 0;
    out.transmitting = 0;
    out.receiving = 0;
    out.idle = 0;
    out.integrated = 0;
    out.error_frame = 0;
    return out;
  endfunction

  class reference_model;
    protocol_engine engine;
    dut_outputs_t out;
    bit hold_valid;
    frame_t hold_frame;
    bit hold_mark;
    bit active_valid;
    frame_t active_frame;
    bit active_mark;
    bit on_bus;
    // Results of the last step, for the bench's own bookkeeping
    step_result_t last_step;
    bit last_was_step;
    // Host-side rules the model itself saw broken (a protocol result without an attempt)
    int model_faults;

    function new();
      engine = new();
      model_faults = 0;
      reset();
    endfunction

    function void reset();
      engine.reset();
      hold_valid = 0;
      hold_frame = '0;
      hold_mark = 0;
      active_valid = 0;
      active_frame = '0;
      active_mark = 0;
      on_bus = 0;
      last_was_step = 0;
      out = reset_outputs();
    endfunction

    function bit pending();
      return active_valid && !active_mark && !on_bus;
    endfunction

    function bit busy();
      return hold_valid || active_valid;
    endfunction

    function void clock(input dut_inputs_t in);
      dut_outputs_t next;
      step_result_t step_result;
      node_modes_t modes;
      bit step;
      bit finish;
      tx_status_e status;
      bit active_next;
      frame_t active_frame_next;
      bit active_mark_next;
      bit on_bus_next;
      bit hold_next;
      bit hold_mark_next;
      if (!in.rst_n) begin
        reset();
        return;
      end
      step = in.sample_point;
      last_was_step = step;
      next = out;
      next.tx_status_valid = 0;
      next.rx_overrun = 0;
      next.arb_lost_valid = 0;
      next.err_valid = 0;
      next.fc_valid = 0;
      next.sof = 0;
      next.eof = 0;
      step_result = empty_result();
      if (step) begin
        modes.listen_only = in.listen_only;
        modes.loopback = in.loopback;
        modes.self_rx = in.self_rx;
        modes.error_passive = in.error_passive;
        modes.bus_off = in.bus_off;
        step_result = engine.step(in.sampled_bit, pending(), active_frame, modes);
        last_step = step_result;
        next.tx_bit = step_result.tx_bit;
        next.tx_enable = step_result.tx_enable;
        next.sof = step_result.frame_sof;
        next.eof = step_result.eof;
        next.transmitting = step_result.transmitting;
        next.receiving = step_result.receiving;
        next.idle = step_result.idle;
        next.integrated = step_result.integrated;
        next.error_frame = step_result.error_frame;
        if (step_result.fc) begin
          next.fc_valid = 1;
          next.fc_kind  = step_result.fc_kind;
        end
        if (step_result.err) begin
          next.err_valid = 1;
          next.err_kind = step_result.err_kind;
          next.err_tx = step_result.err_tx;
          next.err_field = step_result.err_field;
          next.err_index = step_result.err_index;
        end
        if (step_result.arb_lost) begin
          next.arb_lost_valid = 1;
          next.arb_lost_pos   = step_result.arb_pos;
        end
        if ((step_result.done || step_result.lost || step_result.error) && !on_bus) model_faults++;
        if (step_result.start && !pending()) model_faults++;
      end
      // Receive register: a delivery loads it when empty or taken in this clock
      if (step && step_result.deliver) begin
        if (!out.rx_valid || in.rx_ready) begin
          next.rx_valid = 1;
          next.rx_frame = step_result.delivered;
        end else begin
          next.rx_overrun = 1;
        end
      end else if (out.rx_valid && in.rx_ready) begin
        next.rx_valid = 0;
      end
      // Transmit path: the active request finishes, retries or is aborted
      finish = 0;
      status = TXS_SENT;
      active_next = active_valid;
      active_frame_next = active_frame;
      active_mark_next = active_mark || (active_valid && in.tx_abort);
      on_bus_next = on_bus;
      if (active_valid) begin
        if (step && step_result.start) on_bus_next = 1;
        if (step && step_result.done) begin
          finish = 1;
          status = TXS_SENT;
        end else if (step && (step_result.lost || step_result.error)) begin
          on_bus_next = 0;
          if (active_mark || in.tx_abort) begin
            finish = 1;
            status = TXS_ABORTED;
          end else if (in.single_shot) begin
            finish = 1;
            status = step_result.lost ? TXS_LOST : TXS_ERROR;
          end
        end else if (!on_bus && !(step && step_result.start) && (active_mark || in.tx_abort)) begin
          finish = 1;
          status = TXS_ABORTED;
        end
      end
      if (finish) begin
        active_next = 0;
        active_mark_next = 0;
        on_bus_next = 0;
        next.tx_status_valid = 1;
        next.tx_status = status;
      end
      hold_next = hold_valid;
      hold_mark_next = hold_mark || (hold_valid && in.tx_abort);
      if (hold_valid && !active_valid) begin
        active_next = 1;
        active_frame_next = hold_frame;
        active_mark_next = hold_mark || in.tx_abort;
        on_bus_next = 0;
        hold_next = 0;
        hold_mark_next = 0;
      end
      if (in.tx_valid && !hold_valid) begin
        hold_next = 1;
        hold_frame = in.tx_frame;
        hold_mark_next = 0;
      end
      hold_valid = hold_next;
      hold_mark = hold_mark_next;
      active_valid = active_next;
      active_frame = active_frame_next;
      active_mark = active_mark_next;
      on_bus = on_bus_next;
      next.tx_ready = !hold_valid;
      out = next;
    endfunction
  endclass

endpackage
