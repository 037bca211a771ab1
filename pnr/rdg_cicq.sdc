# Layout constraints of rdg_cicq and of its units laid out alone (times in ps, loads in fF)

set clock_port clk_i
set clock_period 1875

# Port budget as shares of the period
# As in synthesis, every port leaves or enters through a register in the
# next unit or on the chip, so each side of a port gets a fifth of the period.
# The minimum shares stand for the shortest clock-to-output of the launching
# register and the hold time of the capturing one.
set input_share_max 0.20
set input_share_min 0.05
set output_share_max 0.20
set output_share_min 0.02

set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Every input but the clock, the reset included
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
# from it is timed. This is the only exception.
set strap_ports [get_ports -quiet group_id_i*]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
