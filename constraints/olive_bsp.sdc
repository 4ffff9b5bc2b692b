# olive_bsp timing constraints: one 40 MHz clock, delays on every port.
set clk_period 25.0
set io_delay 5.0

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay $io_delay -clock clk $non_clock_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_load 0.02 [all_outputs]
