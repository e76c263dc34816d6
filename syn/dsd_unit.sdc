# One unit alone at 320 MHz
set clk_period 3125
set clk_setup_margin 50
set clk_hold_margin 10
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $clk_setup_margin [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_margin [get_clocks clk]

# The same port budgets as the unit's layout
source [file join [file dirname [info script]] pnr budgets.tcl]

# A unit's reset comes from the synchronizer in the top. Its release is
# timed there, once the reset tree is built, so it is cut here.
set_false_path -from [get_ports rst_n]
