# olive_bsp timing constraints: one 40 MHz clock, maximum and minimum delays on every port.
set clk_period 25.0
# Setup: the other side of each port spends 5 ns of the cycle
set io_delay_max 5.0
# Hold: the neighbouring block's launching flop may change an input with no delay after the
# clock edge; an output must stay stable for the receiving flop's hold time (0.05 ns covers the
# fast-corner table of sky130_fd_sc_hd__dfxtp_1) plus a skew budget of 0.50 ns between the two
# blocks' clock trees
set input_delay_min 0.0
set receiving_hold 0.05
set inter_block_skew 0.50
set output_delay_min [expr {-($receiving_hold + $inter_block_skew)}]

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_delay_max -clock clk $non_clock_inputs
set_input_delay -min $input_delay_min -clock clk $non_clock_inputs
set_output_delay -max $io_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load 0.02 [all_outputs]
