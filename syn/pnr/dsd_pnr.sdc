# One unit laid out alone at 320 MHz, at the slow and the fast corner
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Neighbours in the top launch and capture on the same clock. Each side keeps
# a third of the period, and the earliest change at a port is 100 ps after
# the edge. The reset comes from the synchronizer in the top, a flop like the
# others, so it is timed here as a data input once its tree is built.
set inputs [all_inputs -no_clocks]
set_input_delay -max 1000 -clock clk $inputs
set_input_delay -min 100 -clock clk $inputs
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 100 -clock clk [all_outputs]

# Port drive and load of a small cell in the neighbour
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 [all_outputs]
