# One engine alone at 320 MHz
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The dispatcher, the LLR unit and the classifier drive and take these ports
# from flops, but eng_disp_ready and the result and park handovers see
# llr_eng_ready, cls_eng_park_ready and jp_flush within the cycle, so the
# inputs are given two thirds of the period.
set data_inputs [get_ports {jp_flush disp_eng_valid disp_eng_task* llr_eng_ready cls_eng_park_ready}]
set_input_delay -max 1000 -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max 1000 -clock clk [all_outputs]
set_output_delay -min 100 -clock clk [all_outputs]

# The reset is released through the synchronizer, so only its assertion is asynchronous.
set_false_path -from [get_ports rst_n]
