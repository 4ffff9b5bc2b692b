// One harness property for SymbiYosys, read by the Yosys frontend with -formal. It is checked on
// the present state, so that an induction step assumes it in every clock it spans, and only
// while i_check is high (from the first reset on, see fv_armed).
module fv_assert (
    input wire i_check,
    input wire i_ok
);

  always @(*) begin
    if (i_check) begin
      assert (i_ok);
    end
  end

endmodule
