// olive_bsp stuff monitor: run length of equal sampled bits from SOF to the end of the CRC
// sequence. One monitor tells a transmitter where to insert a stuff bit and a receiver where to
// remove one, and flags a stuff error on a sixth equal bit.
module olive_bsp_stuff
  import olive_bsp_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_step,
    input  logic i_bit,
    input  logic i_sof,
    input  logic i_last,
    input  logic i_clear,
    output logic o_stuff_bit,
    output logic o_stuff_error,
    output logic o_next_stuff,
    output logic o_stuff_value
);

  localparam int RUN_W = 3;
  localparam logic [RUN_W-1:0] RUN_ZERO = '0;
  localparam logic [RUN_W-1:0] RUN_ONE = RUN_W'(1);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(STUFF_WIDTH);

  logic             on_r;
  logic             on_nxt;
  logic             tail_r;
  logic             tail_nxt;
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic             prev_r;
  logic             prev_nxt;

  // The step's result before a clear: o_next_stuff reads it so that the clear, which depends on
  // the stuff error, does not lengthen the path to the next transmitted bit
  logic             on_step;
  logic             tail_step;
  logic [RUN_W-1:0] run_step;
  logic             prev_step;
  logic             stuff_bit;

  // After five equal bits the current bit is a stuff bit, whatever its value
  assign stuff_bit = on_r && (run_r == RUN_FULL);

  always_comb begin
    on_step   = on_r;
    tail_step = tail_r;
    run_step  = run_r;
    prev_step = prev_r;
    if (i_sof) begin
      on_step   = 1'b1;
      tail_step = 1'b0;
      run_step  = RUN_ONE;
      prev_step = i_bit;
    end else if (on_r) begin
      prev_step = i_bit;
      if (stuff_bit) begin
        // The stuff bit is the first bit of the next run; after the CRC sequence it is the last
        run_step = RUN_ONE;
        if (tail_r) begin
          on_step = 1'b0;
        end
      end else begin
        if (i_bit == prev_r) begin
          run_step = run_r + RUN_ONE;
        end else begin
          run_step = RUN_ONE;
        end
        // After the last CRC bit only a stuff bit that is already due is still checked
        if (i_last) begin
          tail_step = 1'b1;
          if (run_step != RUN_FULL) begin
            on_step = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    on_nxt   = on_r;
    tail_nxt = tail_r;
    run_nxt  = run_r;
    prev_nxt = prev_r;
    if (i_step) begin
      if (i_clear) begin
        on_nxt   = 1'b0;
        tail_nxt = 1'b0;
        run_nxt  = RUN_ZERO;
      end else begin
        on_nxt   = on_step;
        tail_nxt = tail_step;
        run_nxt  = run_step;
        prev_nxt = prev_step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r   <= 1'b0;
      tail_r <= 1'b0;
      run_r  <= RUN_ZERO;
      prev_r <= RECESSIVE;
    end else begin
      on_r   <= on_nxt;
      tail_r <= tail_nxt;
      run_r  <= run_nxt;
      prev_r <= prev_nxt;
    end
  end

  assign o_stuff_bit   = stuff_bit;
  assign o_stuff_error = i_step && stuff_bit && (i_bit == prev_r);
  assign o_next_stuff  = on_step && (run_step == RUN_FULL);
  assign o_stuff_value = ~i_bit;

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

  // The run never passes five equal bits
  a_run_bounded : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    run_r <= RUN_FULL)
  else $error("stuff run length %0d above %0d", run_r, STUFF_WIDTH);

  // A running monitor has seen at least one bit
  a_run_started : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    on_r |-> (run_r != RUN_ZERO))
  else $error("stuff monitor on with an empty run");

  // After the last CRC bit the monitor stays on only for a due stuff bit
  a_tail_only_stuff : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (on_r && tail_r) |-> stuff_bit)
  else $error("stuff monitor on after the CRC sequence without a due stuff bit");

  // A stuff error is a stuff bit in a step
  a_error_on_stuff_bit : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_stuff_error |-> (i_step && o_stuff_bit))
  else $error("stuff error outside a stuff bit");

  // The state moves only in a step
  a_state_in_step : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !i_step |=> ($stable(on_r) && $stable(tail_r) && $stable(run_r) && $stable(prev_r)))
  else $error("stuff monitor changed between steps");

  // SOF and the last CRC bit never come together
  a_sof_not_last : assert property (
    @(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_step |-> !(i_sof && i_last))
  else $error("SOF and the last CRC bit in one step");

  // verilog_format: on
`endif

endmodule
