// olive_bsp receive path: deserializer of destuffed frame bits into an assembly record, and the
// output register on valid/ready. A valid frame that finds the output still full is dropped, the
// held record is kept and an overrun is raised.
module olive_bsp_rx_frame
  import olive_bsp_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_step,
    input  logic                 i_bit,
    input  logic                 i_sof,
    input  logic                 i_store,
    input  field_e               i_field,
    input  logic   [INDEX_W-1:0] i_index,
    input  logic                 i_deliver,
    output logic                 o_rx_valid,
    input  logic                 i_rx_ready,
    output frame_t               o_rx_frame,
    output logic                 o_rx_overrun
);

  localparam frame_t FRAME_EMPTY = '0;

  frame_t assembly_r;
  frame_t assembly_nxt;
  frame_t out_frame_r;
  frame_t out_frame_nxt;
  logic   out_valid_r;
  logic   out_valid_nxt;
  logic   overrun_r;
  logic   overrun_nxt;
  logic   deliver;
  logic   out_free;

  // Each record bit is written when the position decodes to it: a decoder on the position flops
  // and the sampled bit as data, no arithmetic in the step
  always_comb begin
    assembly_nxt = assembly_r;
    if (i_step && i_sof) begin
      assembly_nxt = FRAME_EMPTY;
    end
    if (i_step && i_store) begin
      unique case (i_field)
        FLD_ID_A: begin
          for (int bit_pos = 0; bit_pos < BASE_ID_W; bit_pos++) begin
            if (i_index == INDEX_W'(bit_pos)) begin
              assembly_nxt.id[ID_W-1-bit_pos] = i_bit;
            end
          end
        end
        FLD_SRR_RTR: begin
          assembly_nxt.rtr = i_bit;
        end
        FLD_IDE: begin
          assembly_nxt.ide = i_bit;
        end
        FLD_ID_B: begin
          for (int bit_pos = 0; bit_pos < EXT_ID_W; bit_pos++) begin
            if (i_index == INDEX_W'(bit_pos)) begin
              assembly_nxt.id[EXT_ID_W-1-bit_pos] = i_bit;
            end
          end
        end
        FLD_RTR: begin
          // The extended format's RTR bit replaces the SRR bit stored before it
          assembly_nxt.rtr = i_bit;
        end
        FLD_DLC: begin
          for (int bit_pos = 0; bit_pos < DLC_W; bit_pos++) begin
            if (i_index == INDEX_W'(bit_pos)) begin
              assembly_nxt.dlc[DLC_W-1-bit_pos] = i_bit;
            end
          end
        end
        FLD_DATA: begin
          for (int byte_pos = 0; byte_pos < DATA_BYTES_MAX; byte_pos++) begin
            for (int bit_pos = 0; bit_pos < BYTE_W; bit_pos++) begin
              if (i_index == INDEX_W'(byte_pos * BYTE_W + bit_pos)) begin
                assembly_nxt.data[byte_pos][BYTE_W-1-bit_pos] = i_bit;
              end
            end
          end
        end
        default: begin
          // SOF, R1, R0 and every later field are not part of the record
        end
      endcase
    end
  end

  // The output register takes a delivery when it is empty or handed over in this clock
  assign deliver  = i_step && i_deliver;
  assign out_free = !out_valid_r || i_rx_ready;

  always_comb begin
    out_frame_nxt = out_frame_r;
    out_valid_nxt = out_valid_r && !i_rx_ready;
    overrun_nxt   = 1'b0;
    if (deliver) begin
      if (out_free) begin
        out_frame_nxt = assembly_r;
        out_valid_nxt = 1'b1;
      end else begin
        overrun_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      assembly_r  <= FRAME_EMPTY;
      out_frame_r <= FRAME_EMPTY;
      out_valid_r <= 1'b0;
      overrun_r   <= 1'b0;
    end else begin
      assembly_r  <= assembly_nxt;
      out_frame_r <= out_frame_nxt;
      out_valid_r <= out_valid_nxt;
      overrun_r   <= overrun_nxt;
    end
  end

  assign o_rx_valid   = out_valid_r;
  assign o_rx_frame   = out_frame_r;
  assign o_rx_overrun = overrun_r;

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

  // verilog_format: off  (the formatter splits the system calls in properties over lines)

  // The output stays valid until the host takes it
  a_valid_held : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_rx_valid && !i_rx_ready) |=> o_rx_valid)
  else $error("received record withdrawn before the host took it");

  // The output record is stable while valid and not taken
  a_record_stable : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_rx_valid && !i_rx_ready) |=> $stable(o_rx_frame))
  else $error("received record changed while valid and not taken");

  // The output becomes valid only by a delivery
  a_valid_by_delivery : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (!o_rx_valid || i_rx_ready) ##1 o_rx_valid |-> $past(deliver))
  else $error("received record valid without a delivery");

  // An overrun is a delivery that found the output full, one clock after it
  a_overrun_is_drop : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    1'b1 |=> (o_rx_overrun == $past(deliver && o_rx_valid && !i_rx_ready)))
  else $error("overrun without a dropped delivery");

  // The assembly record moves only in a step
  a_assembly_in_step : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !i_step |=> $stable(assembly_r))
  else $error("assembly record changed between steps");

  // A stored bit is always in a field of the record, at an index inside it
  a_store_in_record : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_step && i_store) |->
      (((i_field == FLD_ID_A) && (i_index < INDEX_W'(BASE_ID_W))) ||
       (i_field == FLD_SRR_RTR) || (i_field == FLD_IDE) ||
       ((i_field == FLD_ID_B) && (i_index < INDEX_W'(EXT_ID_W))) ||
       (i_field == FLD_RTR) || (i_field == FLD_R1) || (i_field == FLD_R0) ||
       ((i_field == FLD_DLC) && (i_index < INDEX_W'(DLC_W))) ||
       (i_field == FLD_DATA)))
  else $error("frame bit stored outside the record: field %0d index %0d", i_field, i_index);

  // verilog_format: on
`endif

endmodule
