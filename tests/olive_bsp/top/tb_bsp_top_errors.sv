// olive_bsp top bench, errors: every error kind injected at every field by flipping the bits that
// all nodes, the block alone or one node sees; errors in flags, wait and delimiters, overload
// frames, superposed flags, error-passive ACK; events and flags against the reference model.
`timescale 1ns / 1ps
module tb_bsp_top_errors;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;
  import olive_bsp_tb_env_pkg::*;
  import olive_bsp_tb_scenarios_pkg::*;

  // 40 MHz
  localparam realtime CLOCK_HALF_PERIOD = 12.5ns;

  logic clk;
  olive_bsp_tb_if pins (.i_clk(clk));
  olive_bsp_tb_dut block (.pins(pins));

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  bench_env env;

  // The bench's clock process: bit strobes, bus, host side and comparison, every clock
  always @(negedge clk) begin
    if (env != null) env.cycle();
  end

  initial begin
    bench_scenarios run;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    env = new("tb_bsp_top_errors", pins, 1);
    run = new(env);
    begin
      int sweep_cases;
      int flag_cases;
      int longest;
      sweep_cases = 0;
      flag_cases = 0;
      longest = 0;
      run.add_nodes(3);
      env.source.configure_random(8, 12, 25);
      env.reset_dut(3);
      env.run_bits(14);
      run.error_sweep(sweep_cases);
      run.flag_scenarios(flag_cases, longest);
      run.passive_ack(flag_cases);
      run.random_errors(600, sweep_cases);
      env.figure(
          "error_detections_not_at_model_bit", $sformatf("%0d", env.mismatch_err), "0", $sformatf(
          "(%0d field disturbances, %0d in flags and overload frames)", sweep_cases, flag_cases));
      env.figure("flags_not_at_model_bit", $sformatf("%0d", env.mismatch_bit), "0", $sformatf(
                 "(and %0d of %0d flags not starting in the bit after the detection)",
                 env.flag_errors,
                 env.flag_checks
                 ));
      env.figure("event_lists_differing", $sformatf("%0d", env.mismatch_fc), "0", $sformatf(
                 "(%0d events from the block)", env.dut_events_total));
      env.figure("longest_superposed_flag_bits", $sformatf("%0d", longest), "12",
                 "(ISO 11898-1 error signalling: at most twice the flag)");
    end
    env.report();
    $finish;
  end
endmodule
