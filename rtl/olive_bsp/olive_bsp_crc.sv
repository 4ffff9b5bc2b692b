// olive_bsp CRC-15: the one register over the destuffed bus bits from SOF to the last CRC bit.
// It keeps shifting through the CRC sequence, so a transmitter sends its most significant bit
// bit by bit and every node checks for a zero remainder after the fifteenth CRC bit.
module olive_bsp_crc
  import olive_bsp_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_step,
    input  logic             i_bit,
    input  logic             i_sof,
    input  logic             i_shift,
    output logic [CRC_W-1:0] o_crc,
    output logic             o_next_msb,
    output logic             o_zero
);

  localparam logic [CRC_W-1:0] CRC_ZERO = '0;

  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] crc_base;
  logic [CRC_W-1:0] crc_step;
  logic             feedback;

  // SOF restarts the register before its own bit is shifted in
  assign crc_base = i_sof ? CRC_INIT : crc_r;
  assign feedback = i_bit ^ crc_base[CRC_W-1];

  // One LFSR step of the generator polynomial, most significant bit first
  always_comb begin
    crc_step = crc_base;
    if (i_shift) begin
      crc_step = {crc_base[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : CRC_ZERO);
    end
  end

  assign crc_nxt = i_step ? crc_step : crc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= CRC_ZERO;
    end else begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc      = crc_r;
  assign o_next_msb = crc_step[CRC_W-1];
  assign o_zero     = (crc_r == CRC_ZERO);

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

  // The register shifts only in a step
  a_shift_in_step : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_shift |-> i_step)
  else $error("CRC shift outside a step");

  // The register holds between steps
  a_hold_between_steps : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !i_step |=> $stable(crc_r))
  else $error("CRC register changed between steps");

  // The zero flag is the register's
  a_zero_flag : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_zero == (crc_r == CRC_ZERO))
  else $error("CRC zero flag disagrees with the register");

  // Shifting in the sent CRC bit clears the feedback: the remainder walks out
  a_msb_clears_feedback : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_step && i_shift && !i_sof && (i_bit == crc_r[CRC_W-1])) |=>
      (crc_r == {$past(crc_r[CRC_W-2:0]), 1'b0}))
  else $error("CRC step with the register's own bit did not shift the remainder out");

  // verilog_format: on
`endif

endmodule
