# One unit alone at 320 MHz
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# A third of the period for the neighbour on each side. A path that goes
# straight through the unit (a ready that follows a ready) then keeps the
# last third, as it has to share the cycle with the units on both sides.
set_input_delay -max 1000 -clock clk [all_inputs -no_clocks]
set_input_delay -min 100 -clock clk [all_inputs -no_clocks]
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 100 -clock clk [all_outputs]

# A unit's reset comes from the synchronizer in the top. Its release is
# timed there, once the reset tree is built, so it is cut here.
set_false_path -from [get_ports rst_n]
