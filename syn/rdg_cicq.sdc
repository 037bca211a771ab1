# Constraints of rdg_cicq and of its units run alone (times in ps, loads in fF)

set clock_port clk_i
set clock_period 1875

# Port budget as shares of the period
# Every record between units and every port of the instance leaves or enters
# through a register, so a port gets a fifth of the period for the wire and
# the register on the other side. The minimum shares stand for the shortest
# clock-to-output of the register that launches an input and for the hold
# time of the register that captures an output.
set input_share_max 0.20
set input_share_min 0.05
set output_share_max 0.20
set output_share_min 0.02

set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

create_clock -name clk -period $clock_period [get_ports $clock_port]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port delays
set_input_delay -clock clk -max [expr {$clock_period * $input_share_max}] $data_inputs
set_input_delay -clock clk -min [expr {$clock_period * $input_share_min}] $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * $output_share_max}] $data_outputs
set_output_delay -clock clk -min [expr {-$clock_period * $output_share_min}] $data_outputs

# Port drive and load
set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load $data_outputs

# Group strap
# The chip top ties group_id_i of each instance to a constant, so no path
# from it is timed.
set strap_ports [get_ports -quiet group_id_i*]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
