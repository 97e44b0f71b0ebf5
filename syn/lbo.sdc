# Timing constraints of the decoder, 384 MHz on the one clock (ASAP7 works in ps).

set clk_period 2604
set clk_port [get_ports i_clk]
create_clock -name core_clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks core_clk]

# PORT DELAYS
# The block sits beside the control system on the same clock, so every port is
# given 40 % of the period outside at the slow corner and 20 ps at the fast one.
set data_inputs [delete_from_list [all_inputs] [list $clk_port [get_ports i_rst_n]]]
set_input_delay -max [expr {0.4 * $clk_period}] -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max [expr {0.4 * $clk_period}] -clock core_clk [all_outputs]
set_output_delay -min 20 -clock core_clk [all_outputs]

# The reset is synchronous but reaches every flop unbuffered until the tree is
# built, so it gets half a period of input delay.
set_input_delay -max [expr {0.5 * $clk_period}] -clock core_clk [get_ports i_rst_n]
set_input_delay -min 20 -clock core_clk [get_ports i_rst_n]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
