// olive_bsp top bench, traffic: random frames of every format and DLC with three behavioural
// nodes at random and at 500 kbit/s bit lengths, back-to-back transmit and receive timing, reset
// in operation; every output compared clock by clock with the reference model.
`timescale 1ns / 1ps
module tb_bsp_top_traffic;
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
    env = new("tb_bsp_top_traffic", pins, 1);
    run = new(env);
    begin
      int gaps;
      int gap_errors;
      int delivered;
      int expected;
      gaps = 0;
      gap_errors = 0;
      delivered = 0;
      expected = 0;
      run.worked_examples();
      run.add_nodes(3);
      run.start(1);
      // The host takes each record after a random number of clocks
      env.rx_policy = RX_RANDOM;
      env.rx_ready_percent = 20;
      env.phase = "random traffic, random bit lengths";
      run.random_traffic(256);
      env.rx_policy = RX_ALWAYS;
      env.phase = "back-to-back, random bit lengths";
      run.back_to_back(6, gaps, gap_errors, delivered, expected);
      env.phase = "reset in operation";
      run.reset_in_operation(env.cases);
      // The shortest bits the bit contract allows: three to six clocks, the transmit point often
      // in the clock right after the sample point
      env.source.configure_random(3, 6, 50);
      env.phase = "random traffic, short bits";
      run.random_traffic(64);
      run.back_to_back(6, gaps, gap_errors, delivered, expected);
      // 500 kbit/s: 80 clocks a bit, sample point in clock 65 (81.25 %)
      env.source.configure_fixed(80, 65);
      env.phase = "random traffic, 500 kbit/s";
      run.random_traffic(32);
      run.back_to_back(6, gaps, gap_errors, delivered, expected);
      env.figure("back_to_back_gaps_not_3", $sformatf("%0d", gap_errors), "0", $sformatf(
                 "(%0d gaps measured, random, short and 500 kbit/s bit lengths)", gaps));
      env.figure("back_to_back_received", $sformatf("%0d/%0d", delivered, expected), "all",
                 $sformatf("(host ready just under one frame time, %0d overruns)", env.overruns));
    end
    env.report();
    $finish;
  end
endmodule
