// olive_bsp top bench, modes: error-passive suspend, bus-off silence and its 11-bit events, bus-off
// from the counters and recovery, listen-only, loopback, self-reception, overrun, abort in every
// phase and single-shot.
`timescale 1ns / 1ps
module tb_bsp_top_modes;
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
    env = new("tb_bsp_top_modes", pins, 1);
    run = new(env);
    begin
      int idle_events;
      idle_events = 0;
      run.add_nodes(3);
      run.start(1);
      run.suspend(env.cases);
      run.bus_off(env.cases, idle_events);
      run.modes(env.cases);
      run.overrun(env.cases);
      run.stuck_dominant(env.cases);
      run.abort_and_single_shot(env.cases);
      run.random_aborts(60, env.cases);
      run.reset_in_operation(env.cases);
      $display("INFO tb_bsp_top_modes: %0d bus-off 11-bit events", idle_events);
    end
    env.report();
    $finish;
  end
endmodule
