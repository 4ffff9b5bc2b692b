// The bench's own models on their bus without the block: the behavioural nodes and the reference
// model (standing in for the block's pins) run every scenario against each other.
`timescale 1ns / 1ps
module tb_bsp_top_models;
  import olive_bsp_pkg::*;
  import olive_bsp_tb_frames_pkg::*;
  import olive_bsp_tb_env_pkg::*;
  import olive_bsp_tb_scenarios_pkg::*;

  // 40 MHz
  localparam realtime CLOCK_HALF_PERIOD = 12.5ns;

  logic clk;
  olive_bsp_tb_if pins (.i_clk(clk));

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
    env = new("tb_bsp_top_models", pins, 0);
    run = new(env);
    begin
      int gaps;
      int gap_errors;
      int delivered;
      int expected;
      int wrong_winner;
      int lost_or_dup;
      int out_of_order;
      int disturbances;
      int longest;
      int idle_events;
      gaps = 0;
      gap_errors = 0;
      delivered = 0;
      expected = 0;
      wrong_winner = 0;
      lost_or_dup = 0;
      out_of_order = 0;
      disturbances = 0;
      longest = 0;
      idle_events = 0;
      run.worked_examples();
      run.add_nodes(3);
      run.start(1);
      run.random_traffic(64);
      run.back_to_back(4, gaps, gap_errors, delivered, expected);
      env.check(gap_errors == 0 && delivered == expected, "models: back-to-back timing");
      run.arbitration_rounds(10, wrong_winner, lost_or_dup, out_of_order);
      env.check(wrong_winner == 0 && lost_or_dup == 0 && out_of_order == 0,
                "models: arbitration order");
      run.error_sweep(disturbances);
      run.flag_scenarios(disturbances, longest);
      run.passive_ack(disturbances);
      run.random_errors(200, disturbances);
      env.check(longest <= 12, $sformatf("models: longest superposed flag %0d bits", longest));
      run.suspend(env.cases);
      run.bus_off(env.cases, idle_events);
      run.modes(env.cases);
      run.overrun(env.cases);
      run.stuck_dominant(env.cases);
      run.abort_and_single_shot(env.cases);
      run.random_aborts(60, env.cases);
      run.reset_in_operation(env.cases);
    end
    env.report();
    $finish;
  end
endmodule
