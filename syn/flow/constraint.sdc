current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_port_name clk_i
set clk_period 15.625

# Neighbouring blocks use up to 30 % of the cycle on each side.
set io_max_delay [expr {0.3 * $clk_period}]

# The neighbour of a unit is a register on the same balanced clock tree. Its data changes no
# earlier than the fastest clock-to-Q of a flop (0.12 ns for sg13g2_dfrbp_1 at the fast corner)
# after the clock reaches it, and its flops need no hold time beyond the hold uncertainty, so an
# output must only not change before the clock edge at the neighbour.
set io_min_delay 0.1
set io_hold_need 0.0

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
# Setup takes jitter and a skew margin. Hold compares launch and capture on the same edge, where
# jitter does not apply and the skew is in the propagated clock, so it keeps a small margin only.
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.05 [get_clocks $clk_name]

# Port delays count from the clock at one of the unit's own flops (-reference_pin), so after
# clock tree synthesis they include the insertion delay that the neighbour's register sees too.
# Without it every port-to-register path looks short for hold by the whole insertion delay.
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell [get_property [get_cells -of_objects $pin] ref_name]
  if {[string match sg13g2_* $cell]} {
    set reference [list -reference_pin $pin]
    break
  }
}

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max_delay -clock $clk_name {*}$reference $non_clock_inputs
set_input_delay -min $io_min_delay -clock $clk_name {*}$reference $non_clock_inputs
set_output_delay -max $io_max_delay -clock $clk_name {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_hold_need}] -clock $clk_name {*}$reference [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $non_clock_inputs
set_load 0.01 [all_outputs]
