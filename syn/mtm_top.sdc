# Malaga-TM timing constraints

set clock_period 10.416
set port_share 0.3
set hold_delay 0.1

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.2 [get_clocks clk]

# Ports are timed against the same clock with separate minimum and maximum delays
set port_delay [expr {$clock_period * $port_share}]
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
if {[llength $reset_port]} {
  set data_inputs [delete_from_list $data_inputs $reset_port]
}
set_input_delay -max $port_delay -clock clk $data_inputs
set_input_delay -min $hold_delay -clock clk $data_inputs
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min $hold_delay -clock clk [all_outputs]

# The reset fans out to every register and is buffered only in layout, so it is
# left untimed in synthesis and timed like a data input once MTM_TIME_RESET is set
if {[llength $reset_port] && [info exists ::env(MTM_TIME_RESET)]} {
  set_input_delay -max $port_delay -clock clk $reset_port
  set_input_delay -min $hold_delay -clock clk $reset_port
} elseif {[llength $reset_port]} {
  set_false_path -from $reset_port
}
