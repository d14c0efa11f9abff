set clock_period 2222
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min 0

# clock
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

# ports
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock i_clk $data_inputs
set_input_delay -min $input_min -clock i_clk $data_inputs
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]

# Wired sources are asynchronous. They reach logic only through the two-flop
# synchronizers and the edge capture cells, and o_qactive only as a request to
# restart the clock. Unit runs without these ports skip the exception.
set wired_inputs [get_ports -quiet {i_wired[*]}]
if {[llength $wired_inputs] > 0} {
  set_false_path -from $wired_inputs
}

# The power inputs come from the clock, power and core domains, which are
# asynchronous to i_clk. They reach logic only through two-flop synchronizers,
# and i_core_awake reaches o_qactive only as a request to restart the clock.
set power_inputs [get_ports -quiet {i_qreqn i_wake_ack[*] i_core_awake[*]}]
if {[llength $power_inputs] > 0} {
  set_false_path -from $power_inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
