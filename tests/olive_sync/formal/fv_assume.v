// One input rule of a harness for SymbiYosys, read by the Yosys frontend with -formal: the
// solver considers only input sequences that keep i_ok high in every clock.
module fv_assume (
    input wire i_ok
);

  always @(*) begin
    assume (i_ok);
  end

endmodule
