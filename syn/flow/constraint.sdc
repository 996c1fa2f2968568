current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_port_name clk_i
set clk_period 15.625

# Neighbouring blocks use up to 30 % of the cycle on each side. Their fastest path and their
# hold need are both 0.4 ns.
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 0.4

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
# Setup takes jitter and a skew margin. Hold compares launch and capture on the same edge, where
# jitter does not apply and the skew is in the propagated clock, so it keeps a small margin only.
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.05 [get_clocks $clk_name]

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock $clk_name $non_clock_inputs
set_input_delay -min $io_min_delay -clock $clk_name $non_clock_inputs
set_output_delay -max $io_max_delay -clock $clk_name [all_outputs]
set_output_delay -min [expr {-$io_min_delay}] -clock $clk_name [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.01 [all_outputs]
