// Check enable of a harness for SymbiYosys, read by the Yosys frontend with -formal. The design
// state is defined from the first reset on: the checks run in every clock after the first reset
// that is not itself a reset clock. One instance per harness, so that every check of an
// induction step is enabled together.
module fv_armed (
    input  wire i_clk,
    input  wire i_rst_n,
    output wire o_check
);

  reg seen_reset_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_reset_r <= 1'b1;
    end
  end

  assign o_check = seen_reset_r && i_rst_n;

endmodule
