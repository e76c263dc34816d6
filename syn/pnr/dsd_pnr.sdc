# One unit laid out alone at 320 MHz, at the slow and the fast corner
set clk_period 3125
set clk_setup_margin 50
set clk_hold_margin 10
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_setup_margin [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_margin [get_clocks clk]

# Port budgets shared with the unit's synthesis. The flow runs a copy of this
# file from its results folder, so the table is found through the config.
if {[info exists ::env(DESIGN_CONFIG)]} {
  source [file join [file dirname $::env(DESIGN_CONFIG)] budgets.tcl]
} else {
  source [file join [file dirname [info script]] budgets.tcl]
}

# The reset comes from the synchronizer in the top, a flop like the others,
# so it is timed here as a data input once its tree is built
set_input_delay -max 1000 -clock clk [get_ports rst_n]
set_input_delay -min 100 -clock clk [get_ports rst_n]

# Port drive and load of a small cell in the neighbour
set inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 [all_outputs]
