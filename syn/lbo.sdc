# Timing constraints of the decoder, 384 MHz on the one clock (ASAP7 works in ps).

set clk_period 2604
set clk_port [get_ports i_clk]
create_clock -name core_clk -period $clk_period $clk_port

# Jitter does not act between launch and capture on one edge, so hold keeps
# only a margin for skew that the extracted tree does not show.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# PORT DELAYS
# The block sits beside the control system on the same clock, so every port is
# given 40 % of the period outside at the slow corner. Inputs come from flops
# on the same clock tree, so their earliest change is the tree's insertion
# delay (about 100 ps on one unit) plus a clock-to-output after the edge.
# The flops that capture the outputs sit on the same tree, so an output must
# hold past that insertion delay plus their hold time, which is a negative
# minimum output delay.
set tree_insertion 100
set capture_hold 20
set data_inputs [delete_from_list [all_inputs] [list $clk_port [get_ports i_rst_n]]]
set input_min [expr {0.05 * $clk_period}]
set_input_delay -max [expr {0.4 * $clk_period}] -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock core_clk [all_outputs]
set_output_delay -min [expr {-($tree_insertion + $capture_hold)}] -clock core_clk [all_outputs]

# The reset is synchronous but reaches every flop unbuffered until the tree is
# built, so it gets half a period of input delay.
set_input_delay -max [expr {0.5 * $clk_period}] -clock core_clk [get_ports i_rst_n]
set_input_delay -min $input_min -clock core_clk [get_ports i_rst_n]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
