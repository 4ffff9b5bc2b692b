// olive_bsp top bench, arbitration: the block and three behavioural nodes contend with shared
// identifier prefixes, base against extended and data against remote; the lowest wins, losers
// retry, every frame is delivered once in priority order.
`timescale 1ns / 1ps
module tb_bsp_top_arbitration;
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
    env = new("tb_bsp_top_arbitration", pins, 1);
    run = new(env);
    begin
      int rounds;
      int wrong_winner;
      int lost_or_dup;
      int out_of_order;
      rounds = 120;
      wrong_winner = 0;
      lost_or_dup = 0;
      out_of_order = 0;
      run.add_nodes(3);
      run.start(1);
      run.arbitration_rounds(rounds, wrong_winner, lost_or_dup, out_of_order);
      env.figure("contests_not_won_by_lowest", $sformatf("%0d", wrong_winner), "0", $sformatf(
                 "(%0d rounds of 4 to 7 frames, 4 senders)", rounds));
      env.figure("frames_lost_or_duplicated", $sformatf("%0d", lost_or_dup), "0", "");
      env.figure("frames_out_of_priority_order", $sformatf("%0d", out_of_order), "0", "");
    end
    env.report();
    $finish;
  end
endmodule
